// Accumulator

module abx_acc
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_pass_valid,
  output logic                          o_pass_ready,
  input  pass_t                         i_pass,
  input  logic                          i_feed_ready,
  input  drain_t [ARRAY_ROWS-1:0]       i_drain,
  input  chk_t   [ARRAY_ROWS-1:0]       i_chk,
  input  arr_err_t                      i_arr_err,
  input  logic                          i_mx_valid,
  input  mx_blk_t                       i_mx,
  output logic                          o_sp_valid,
  input  logic                          i_sp_ready,
  output sp_req_t                       o_sp_req,
  input  logic                          i_sp_rsp_valid,
  input  sp_rsp_t                       i_sp_rsp,
  output logic                          o_pass_done_valid,
  output logic [PASS_ID_W-1:0]          o_pass_done_id,
  output logic                          o_pass_done_bad,
  output logic                          o_out_valid,
  input  logic                          i_out_ready,
  output acc_out_t                      o_out,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic                          o_err_valid,
  output job_err_t                      o_err,
  output logic                          o_cnt_cksum
);

  assign o_pass_ready = '0;
  assign o_sp_valid = '0;
  assign o_sp_req = '0;
  assign o_pass_done_valid = '0;
  assign o_pass_done_id = '0;
  assign o_pass_done_bad = '0;
  assign o_out_valid = '0;
  assign o_out = '0;
  assign o_ctx_idle = '1;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_cnt_cksum = '0;

endmodule
