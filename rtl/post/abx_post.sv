// Post-processing

module abx_post
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_in_valid,
  output logic                          o_in_ready,
  input  acc_out_t                      i_in,
  input  job_t [NUM_CTX-1:0]            i_job,
  output logic                          o_sp_valid,
  input  logic                          i_sp_ready,
  output sp_req_t                       o_sp_req,
  input  logic                          i_sp_rsp_valid,
  input  sp_rsp_t                       i_sp_rsp,
  output logic                          o_rb_valid,
  input  logic                          i_rb_ready,
  output rb_t                           o_rb,
  input  logic                          i_slot_free_valid,
  input  logic                          i_slot_free,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic                          o_err_valid,
  output job_err_t                      o_err
);

  assign o_in_ready = '0;
  assign o_sp_valid = '0;
  assign o_sp_req = '0;
  assign o_rb_valid = '0;
  assign o_rb = '0;
  assign o_ctx_idle = '1;
  assign o_err_valid = '0;
  assign o_err = '0;

endmodule
