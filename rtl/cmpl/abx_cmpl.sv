// Used-ring writer

module abx_cmpl
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  q_cfg_t [NUM_QUEUES-1:0]         i_q_cfg,
  input  logic   [NUM_QUEUES-1:0]         i_q_clear,
  input  logic                            i_accept_valid,
  output logic                            o_accept_ready,
  input  accept_t                         i_accept,
  input  logic                            i_final_valid,
  input  result_t                         i_final,
  input  logic                            i_nn_valid,
  output logic                            o_nn_ready,
  input  qid_t                            i_nn_qid,
  input  logic                            i_nn_set,
  output logic   [NUM_QUEUES-1:0]         o_nn_done,
  output logic                            o_cw_valid,
  input  logic                            i_cw_ready,
  output cw_req_t                         o_cw,
  input  logic                            i_cwr_valid,
  input  cw_rsp_t                         i_cwr,
  output logic   [NUM_QUEUES-1:0]         o_q_done_valid,
  output logic   [NUM_QUEUES-1:0][2:0]    o_q_done_count,
  output logic   [NUM_QUEUES-1:0][15:0]   o_q_used_idx,
  output logic   [NUM_QUEUES-1:0]         o_q_idle,
  output logic                            o_qerr_valid,
  output q_err_t                          o_qerr
);

  assign o_accept_ready = '0;
  assign o_nn_ready = '0;
  assign o_nn_done = '0;
  assign o_cw_valid = '0;
  assign o_cw = '0;
  assign o_q_done_valid = '0;
  assign o_q_done_count = '0;
  assign o_q_used_idx = '0;
  assign o_q_idle = '1;
  assign o_qerr_valid = '0;
  assign o_qerr = '0;

endmodule
