// Reliability and queue lifecycle

module abx_ras
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  q_cfg_t    [NUM_QUEUES-1:0]    i_q_cfg,
  input  logic      [NUM_QUEUES-1:0]    i_q_reset_req,
  output logic      [NUM_QUEUES-1:0]    o_q_locked,
  output logic      [NUM_QUEUES-1:0]    o_q_force_disable,
  output q_status_t [NUM_QUEUES-1:0]    o_q_status,
  output logic      [NUM_QUEUES-1:0]    o_q_error,
  output logic      [NUM_QUEUES-1:0]    o_q_accept_en,
  output logic      [NUM_QUEUES-1:0]    o_q_stop,
  output logic      [NUM_QUEUES-1:0]    o_q_kill,
  output logic      [NUM_QUEUES-1:0]    o_q_clear,
  input  logic      [NUM_QUEUES-1:0]    i_q_ring_idle,
  input  logic      [NUM_QUEUES-1:0]    i_q_cmpl_idle,
  input  logic      [NUM_QUEUES-1:0]    i_q_rd_busy,
  input  logic      [NUM_QUEUES-1:0]    i_q_wr_busy,
  input  logic                          i_quiesce,
  output logic                          o_idle,
  input  job_t      [NUM_CTX-1:0]       i_job,
  input  logic      [NUM_CTX-1:0]       i_ctx_busy,
  input  logic      [NUM_CTX-1:0]       i_ctx_run,
  input  logic      [NUM_CTX-1:0]       i_ctx_retry,
  input  logic      [NUM_CTX-1:0]       i_ring_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_seq_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_rdma_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_wdma_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_feed_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_acc_ctx_idle,
  input  logic      [NUM_CTX-1:0]       i_post_ctx_idle,
  input  logic                          i_stored_valid,
  input  ctx_t                          i_stored_ctx,
  input  logic                          i_walk_fail_valid,
  input  job_err_t                      i_walk_fail,
  input  logic                          i_ring_qerr_valid,
  input  q_err_t                        i_ring_qerr,
  input  logic                          i_cmpl_qerr_valid,
  input  q_err_t                        i_cmpl_qerr,
  input  logic                          i_rdma_err_valid,
  input  job_err_t                      i_rdma_err,
  input  logic                          i_wdma_err_valid,
  input  job_err_t                      i_wdma_err,
  input  logic                          i_seq_err_valid,
  input  job_err_t                      i_seq_err,
  input  logic                          i_feed_err_valid,
  input  job_err_t                      i_feed_err,
  input  logic                          i_acc_err_valid,
  input  job_err_t                      i_acc_err,
  input  logic                          i_post_err_valid,
  input  job_err_t                      i_post_err,
  input  logic                          i_rdma_stray,
  input  logic                          i_wdma_stray,
  output logic      [NUM_CTX-1:0]       o_ctx_abort,
  output logic      [NUM_CTX-1:0]       o_ctx_release,
  output logic                          o_final_valid,
  output result_t                       o_final,
  output logic                          o_log_valid,
  input  logic                          i_log_ready,
  output err_log_t                      o_log,
  output logic                          o_cnt_retry,
  output logic                          o_cnt_stray
);

  assign o_q_locked = '0;
  assign o_q_force_disable = '0;
  assign o_q_status = '0;
  assign o_q_error = '0;
  assign o_q_accept_en = '0;
  assign o_q_stop = '0;
  assign o_q_kill = '0;
  assign o_q_clear = '0;
  assign o_idle = '1;
  assign o_ctx_abort = '0;
  assign o_ctx_release = '0;
  assign o_final_valid = '0;
  assign o_final = '0;
  assign o_log_valid = '0;
  assign o_log = '0;
  assign o_cnt_retry = '0;
  assign o_cnt_stray = '0;

endmodule
