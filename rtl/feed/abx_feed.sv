// Operand feeder

module abx_feed
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_pass_valid,
  output logic                          o_pass_ready,
  input  pass_t                         i_pass,
  input  logic                          i_acc_ready,
  output logic                          o_spa_valid,
  input  logic                          i_spa_ready,
  output sp_req_t                       o_spa_req,
  input  logic                          i_spa_rsp_valid,
  input  sp_rsp_t                       i_spa_rsp,
  output logic                          o_spb_valid,
  input  logic                          i_spb_ready,
  output sp_req_t                       o_spb_req,
  input  logic                          i_spb_rsp_valid,
  input  sp_rsp_t                       i_spb_rsp,
  output a_op_t [ARRAY_ROWS-1:0]        o_a,
  output b_op_t [ARRAY_COLS-1:0]        o_b,
  output bsum_t                         o_bsum,
  output logic                          o_mx_valid,
  output mx_blk_t                       o_mx,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic                          o_err_valid,
  output job_err_t                      o_err
);

  assign o_pass_ready = '0;
  assign o_spa_valid = '0;
  assign o_spa_req = '0;
  assign o_spb_valid = '0;
  assign o_spb_req = '0;
  assign o_a = '0;
  assign o_b = '0;
  assign o_bsum = '0;
  assign o_mx_valid = '0;
  assign o_mx = '0;
  assign o_ctx_idle = '1;
  assign o_err_valid = '0;
  assign o_err = '0;

endmodule
