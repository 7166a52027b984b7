// Tile sequencer

module abx_seq
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [NUM_QUEUES-1:0]         i_disp_valid,
  input  ctx_t [NUM_QUEUES-1:0]         i_disp_ctx,
  output logic [NUM_QUEUES-1:0]         o_disp_take,
  input  job_t [NUM_CTX-1:0]            i_job,
  output logic                          o_ld_valid,
  input  logic                          i_ld_ready,
  output ld_req_t                       o_ld,
  input  logic                          i_ld_done_valid,
  input  logic [LD_TAG_W-1:0]           i_ld_done_tag,
  output logic                          o_pass_valid,
  input  logic                          i_feed_ready,
  input  logic                          i_acc_ready,
  output pass_t                         o_pass,
  input  logic                          i_pass_done_valid,
  input  logic [PASS_ID_W-1:0]          i_pass_done_id,
  input  logic                          i_pass_done_bad,
  input  logic                          i_stored_valid,
  input  ctx_t                          i_stored_ctx,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic [NUM_CTX-1:0]            o_ctx_run,
  output logic [NUM_CTX-1:0]            o_ctx_retry,
  output logic                          o_err_valid,
  output job_err_t                      o_err
);

  assign o_disp_take = '0;
  assign o_ld_valid = '0;
  assign o_ld = '0;
  assign o_pass_valid = '0;
  assign o_pass = '0;
  assign o_ctx_idle = '1;
  assign o_ctx_run = '0;
  assign o_ctx_retry = '0;
  assign o_err_valid = '0;
  assign o_err = '0;

endmodule
