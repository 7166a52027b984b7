// Used-ring writer

module abx_cmpl
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  q_cfg_t  [NUM_QUEUES-1:0]       i_q_cfg,
    input  logic    [NUM_QUEUES-1:0]       i_q_clear,
    input  logic    [NUM_QUEUES-1:0]       i_q_stop,
    input  logic                           i_accept_valid,
    output logic                           o_accept_ready,
    input  accept_t                        i_accept,
    input  logic                           i_final_valid,
    input  result_t                        i_final,
    input  logic                           i_nn_valid,
    output logic                           o_nn_ready,
    input  qid_t                           i_nn_qid,
    input  logic                           i_nn_set,
    output logic    [NUM_QUEUES-1:0]       o_nn_done,
    output logic                           o_cw_valid,
    input  logic                           i_cw_ready,
    output cw_req_t                        o_cw,
    input  logic                           i_cwr_valid,
    input  cw_rsp_t                        i_cwr,
    output logic    [NUM_QUEUES-1:0]       o_q_done_valid,
    output logic    [NUM_QUEUES-1:0][ 2:0] o_q_done_count,
    output logic    [NUM_QUEUES-1:0][15:0] o_q_used_idx,
    output logic    [NUM_QUEUES-1:0]       o_q_idle,
    output logic                           o_qerr_valid,
    output q_err_t                         o_qerr
);

  localparam int unsigned QSEL_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  logic      [NUM_QUEUES-1:0]       full;
  logic      [NUM_QUEUES-1:0]       final_hit;
  logic      [NUM_QUEUES-1:0]       nn_busy;
  logic      [NUM_QUEUES-1:0]       req_valid;
  cw_req_t   [NUM_QUEUES-1:0]       req;
  logic      [NUM_QUEUES-1:0]       req_take;
  logic      [NUM_QUEUES-1:0]       rsp_valid;
  logic      [NUM_QUEUES-1:0]       log_valid;
  q_err_t    [NUM_QUEUES-1:0]       log_entry;
  logic      [NUM_QUEUES-1:0]       log_take;
  logic      [NUM_QUEUES-1:0]       queue_idle;

  logic                             req_load;
  logic      [NUM_QUEUES-1:0]       req_grant;
  logic      [    QSEL_W-1:0]       req_grant_idx;
  logic                             req_any;
  logic      [NUM_QUEUES-1:0]       log_grant;
  logic      [    QSEL_W-1:0]       log_grant_idx;
  logic                             log_any;
  logic                             cw_valid_r;
  cw_req_t                          cw_r;
  logic                             qerr_valid_r;
  q_err_t                           qerr_r;

  // Used-ring configuration, registered twice. Ring registers change only
  // while their queue is disabled, long before its first completion.
  logic      [NUM_QUEUES-1:0][63:0] used_addr_r;
  logic      [NUM_QUEUES-1:0][ 3:0] size_log2_r;
  logic      [NUM_QUEUES-1:0][63:0] ring_next;
  cmpl_cfg_t [NUM_QUEUES-1:0]       cfg_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cfg
    assign ring_next[q] = used_addr_r[q] + 64'h8_0004;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        used_addr_r[q] <= '0;
        size_log2_r[q] <= '0;
        cfg_r[q] <= '0;
      end else begin
        used_addr_r[q] <= i_q_cfg[q].used_addr;
        size_log2_r[q] <= i_q_cfg[q].size_log2;
        cfg_r[q].flags_addr <= used_addr_r[q];
        cfg_r[q].idx_addr <= used_addr_r[q] + 64'd2;
        cfg_r[q].ring_addr <= used_addr_r[q] + 64'd4;
        cfg_r[q].ring_high_next <= ring_next[q][63:19];
        cfg_r[q].size_mask <= 16'((17'd1 << size_log2_r[q]) - 17'd1);
      end
    end
  end

  assign o_accept_ready = !full[i_accept.qid];
  assign o_nn_ready = !nn_busy[i_nn_qid];

  // Per-queue completion engines
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign rsp_valid[q] = i_cwr_valid && i_cwr.tag[QUEUE_W-1:0] == qid_t'(q);

    abx_cmpl_queue #(
        .QID(q)
    ) u_queue (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (cfg_r[q]),
        .i_clear      (i_q_clear[q]),
        .i_stop       (i_q_stop[q]),
        .i_push       (i_accept_valid && o_accept_ready && i_accept.qid == qid_t'(q)),
        .i_push_ctx   (i_accept.ctx),
        .i_push_head  (i_accept.head),
        .o_full       (full[q]),
        .i_final_valid(i_final_valid),
        .i_final      (i_final),
        .o_final_hit  (final_hit[q]),
        .i_nn_valid   (i_nn_valid && o_nn_ready && i_nn_qid == qid_t'(q)),
        .i_nn_set     (i_nn_set),
        .o_nn_busy    (nn_busy[q]),
        .o_nn_done    (o_nn_done[q]),
        .o_req_valid  (req_valid[q]),
        .o_req        (req[q]),
        .i_req_take   (req_take[q]),
        .i_rsp_valid  (rsp_valid[q]),
        .i_rsp        (i_cwr),
        .o_done_valid (o_q_done_valid[q]),
        .o_done_count (o_q_done_count[q]),
        .o_used_idx   (o_q_used_idx[q]),
        .o_idle       (queue_idle[q]),
        .o_log_valid  (log_valid[q]),
        .o_log        (log_entry[q]),
        .i_log_take   (log_take[q])
    );
  end

  // Pick one queue's write a cycle into the output register
  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_req_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_valid),
      .i_accept   (req_load),
      .o_grant    (req_grant),
      .o_grant_idx(req_grant_idx),
      .o_valid    (req_any)
  );

  assign req_load = req_any && (!cw_valid_r || i_cw_ready);
  assign req_take = req_load ? req_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_valid_r <= 1'b0;
    end else if (!cw_valid_r || i_cw_ready) begin
      cw_valid_r <= req_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      cw_r <= req[req_grant_idx];
    end
  end

  assign o_cw_valid = cw_valid_r;
  assign o_cw = cw_r;

  // Log events, one a cycle
  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_log_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (log_valid),
      .i_accept   (log_any),
      .o_grant    (log_grant),
      .o_grant_idx(log_grant_idx),
      .o_valid    (log_any)
  );

  assign log_take = log_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qerr_valid_r <= 1'b0;
    end else begin
      qerr_valid_r <= log_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_any) begin
      qerr_r <= log_entry[log_grant_idx];
    end
  end

  // A queue is idle only once its last log entry has left the output register
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_idle
    assign o_q_idle[q] = queue_idle[q] && !(qerr_valid_r && qerr_r.qid == qid_t'(q));
  end

  assign o_qerr_valid = qerr_valid_r;
  assign o_qerr = qerr_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold, and every final finds its record
  a_cw_stable :
  assert property (o_cw_valid && !i_cw_ready |=> o_cw_valid && $stable(o_cw));
  a_final_hits :
  assert property (i_final_valid |-> $onehot(final_hit));
  a_accept_room :
  assert property (i_accept_valid |-> o_accept_ready);
`endif

endmodule
