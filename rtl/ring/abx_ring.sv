// Avail poller and chain walker

module abx_ring
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  q_cfg_t [NUM_QUEUES-1:0]         i_q_cfg,
  input  logic   [NUM_QUEUES-1:0]         i_q_doorbell,
  input  logic   [NUM_QUEUES-1:0]         i_q_accept_en,
  input  logic   [NUM_QUEUES-1:0]         i_q_stop,
  input  logic   [NUM_QUEUES-1:0]         i_q_clear,
  output logic   [NUM_QUEUES-1:0][15:0]   o_q_last_avail,
  output logic   [NUM_QUEUES-1:0]         o_q_idle,
  output logic                            o_rd_valid,
  input  logic                            i_rd_ready,
  output ring_rd_req_t                    o_rd_req,
  input  logic                            i_rsp_valid,
  input  ring_rd_rsp_t                    i_rsp,
  output logic                            o_accept_valid,
  input  logic                            i_accept_ready,
  output accept_t                         o_accept,
  input  logic   [NUM_QUEUES-1:0]         i_q_done_valid,
  input  logic   [NUM_QUEUES-1:0][2:0]    i_q_done_count,
  output logic                            o_nn_valid,
  input  logic                            i_nn_ready,
  output qid_t                            o_nn_qid,
  output logic                            o_nn_set,
  input  logic   [NUM_QUEUES-1:0]         i_nn_done,
  output job_t   [NUM_CTX-1:0]            o_job,
  output logic   [NUM_CTX-1:0]            o_ctx_busy,
  output logic   [NUM_QUEUES-1:0]         o_disp_valid,
  output ctx_t   [NUM_QUEUES-1:0]         o_disp_ctx,
  input  logic   [NUM_QUEUES-1:0]         i_disp_take,
  output logic                            o_walk_fail_valid,
  output job_err_t                        o_walk_fail,
  output logic                            o_qerr_valid,
  output q_err_t                          o_qerr,
  input  logic   [NUM_CTX-1:0]            i_ctx_abort,
  input  logic   [NUM_CTX-1:0]            i_ctx_release,
  output logic   [NUM_CTX-1:0]            o_ctx_idle
);

  assign o_q_last_avail = '0;
  assign o_q_idle = '1;
  assign o_rd_valid = '0;
  assign o_rd_req = '0;
  assign o_accept_valid = '0;
  assign o_accept = '0;
  assign o_nn_valid = '0;
  assign o_nn_qid = '0;
  assign o_nn_set = '0;
  assign o_job = '0;
  assign o_ctx_busy = '0;
  assign o_disp_valid = '0;
  assign o_disp_ctx = '0;
  assign o_walk_fail_valid = '0;
  assign o_walk_fail = '0;
  assign o_qerr_valid = '0;
  assign o_qerr = '0;
  assign o_ctx_idle = '1;

endmodule
