// Reliability and queue lifecycle

module abx_ras
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  q_cfg_t    [NUM_QUEUES-1:0]      i_q_cfg,
    input  logic      [NUM_QUEUES-1:0]      i_q_reset_req,
    output logic      [NUM_QUEUES-1:0]      o_q_locked,
    output logic      [NUM_QUEUES-1:0]      o_q_force_disable,
    output q_status_t [NUM_QUEUES-1:0]      o_q_status,
    output logic      [NUM_QUEUES-1:0]      o_q_error,
    output logic      [NUM_QUEUES-1:0]      o_q_accept_en,
    output logic      [NUM_QUEUES-1:0]      o_q_stop,
    output logic      [NUM_QUEUES-1:0]      o_q_kill,
    output logic      [NUM_QUEUES-1:0]      o_q_clear,
    input  logic      [NUM_QUEUES-1:0]      i_q_ring_idle,
    input  logic      [NUM_QUEUES-1:0]      i_q_cmpl_idle,
    input  logic      [NUM_QUEUES-1:0]      i_q_rd_busy,
    input  logic      [NUM_QUEUES-1:0]      i_q_wr_busy,
    input  logic      [NUM_QUEUES-1:0]      i_q_done_valid,
    input  logic      [NUM_QUEUES-1:0][2:0] i_q_done_count,
    input  logic                            i_quiesce,
    output logic                            o_idle,
    input  job_t      [   NUM_CTX-1:0]      i_job,
    input  logic      [   NUM_CTX-1:0]      i_ctx_busy,
    input  logic      [   NUM_CTX-1:0]      i_ctx_run,
    input  logic      [   NUM_CTX-1:0]      i_ctx_retry,
    input  logic      [   NUM_CTX-1:0]      i_ring_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_seq_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_rdma_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_wdma_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_feed_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_acc_ctx_idle,
    input  logic      [   NUM_CTX-1:0]      i_post_ctx_idle,
    input  logic                            i_stored_valid,
    input  ctx_t                            i_stored_ctx,
    input  logic                            i_walk_fail_valid,
    input  job_err_t                        i_walk_fail,
    input  logic                            i_ring_qerr_valid,
    input  q_err_t                          i_ring_qerr,
    input  logic                            i_cmpl_qerr_valid,
    input  q_err_t                          i_cmpl_qerr,
    input  logic                            i_rdma_err_valid,
    input  job_err_t                        i_rdma_err,
    input  logic                            i_wdma_err_valid,
    input  job_err_t                        i_wdma_err,
    input  logic                            i_seq_err_valid,
    input  job_err_t                        i_seq_err,
    input  logic                            i_feed_err_valid,
    input  job_err_t                        i_feed_err,
    input  logic                            i_acc_err_valid,
    input  job_err_t                        i_acc_err,
    input  logic                            i_post_err_valid,
    input  job_err_t                        i_post_err,
    output logic      [   NUM_CTX-1:0]      o_ctx_abort,
    output logic      [   NUM_CTX-1:0]      o_ctx_release,
    output logic                            o_final_valid,
    output result_t                         o_final,
    output logic                            o_log_valid,
    input  logic                            i_log_ready,
    output err_log_t                        o_log,
    output logic                            o_cnt_retry
);

  // The job table and queue configuration carry fields for the other units
  logic unused_fields;
  assign unused_fields = ^{i_job, i_q_cfg};

  // Error sources, in the order that settles errors of one context in one cycle
  localparam int unsigned SOURCES = 7;

  logic [SOURCES-1:0] src_valid;
  job_err_t [SOURCES-1:0] src_err;

  assign src_valid = {
    i_wdma_err_valid,
    i_post_err_valid,
    i_acc_err_valid,
    i_feed_err_valid,
    i_seq_err_valid,
    i_rdma_err_valid,
    i_walk_fail_valid
  };
  assign src_err = {
    i_wdma_err, i_post_err, i_acc_err, i_feed_err, i_seq_err, i_rdma_err, i_walk_fail
  };

  // Per-queue view of the contexts
  logic [NUM_QUEUES-1:0] q_abort;
  logic [NUM_QUEUES-1:0] q_ctx_busy;
  logic [NUM_QUEUES-1:0] q_active;
  logic [NUM_QUEUES-1:0] q_drained;
  logic [NUM_QUEUES-1:0] q_fault;
  logic [NUM_QUEUES-1:0] log_drained;
  logic [NUM_QUEUES-1:0][7:0] last_error;

  // Context records
  logic [NUM_CTX-1:0] all_idle;
  logic [NUM_CTX-1:0] ctx_alloc;
  logic [NUM_CTX-1:0] ctx_ready;
  logic [NUM_CTX-1:0] ctx_select;
  status_e [NUM_CTX-1:0] ctx_code;
  logic [NUM_CTX-1:0][7:0] ctx_detail;
  logic [NUM_CTX-1:0][63:0] ctx_addr;
  logic [NUM_CTX-1:0][7:0] ctx_retries;
  logic [NUM_CTX-1:0][31:0] ctx_cycles;
  qid_t [NUM_CTX-1:0] ctx_qid;
  logic [NUM_CTX-1:0] ctx_queue_abort;

  assign all_idle = i_ring_ctx_idle & i_seq_ctx_idle & i_rdma_ctx_idle & i_wdma_ctx_idle &
      i_feed_ctx_idle & i_acc_ctx_idle & i_post_ctx_idle;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic err_valid;
    status_e err_code;
    logic [7:0] err_detail;
    logic [63:0] err_addr;
    logic stored;

    // Take the first source that names this context
    always_comb begin
      err_valid  = 1'b0;
      err_code   = ST_OK;
      err_detail = '0;
      err_addr   = '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (!err_valid && src_valid[s] && src_err[s].ctx == ctx_t'(c)) begin
          err_valid  = 1'b1;
          err_code   = src_err[s].code;
          err_detail = src_err[s].detail;
          err_addr   = src_err[s].addr;
        end
      end
    end

    assign stored = i_stored_valid && i_stored_ctx == ctx_t'(c);
    assign ctx_qid[c] = i_job[c].qid;
    assign ctx_queue_abort[c] = q_abort[ctx_qid[c]];

    abx_ras_ctx u_ctx (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_busy       (i_ctx_busy[c]),
        .i_budget     (i_job[c].cmd.budget),
        .i_run        (i_ctx_run[c]),
        .i_retry      (i_ctx_retry[c]),
        .i_err_valid  (err_valid),
        .i_err_code   (err_code),
        .i_err_detail (err_detail),
        .i_err_addr   (err_addr),
        .i_stored     (stored),
        .i_queue_abort(ctx_queue_abort[c]),
        .i_all_idle   (all_idle[c]),
        .i_select     (ctx_select[c]),
        .i_release    (o_ctx_release[c]),
        .o_alloc      (ctx_alloc[c]),
        .o_abort      (o_ctx_abort[c]),
        .o_ready      (ctx_ready[c]),
        .o_code       (ctx_code[c]),
        .o_detail     (ctx_detail[c]),
        .o_addr       (ctx_addr[c]),
        .o_retries    (ctx_retries[c]),
        .o_cycles     (ctx_cycles[c])
    );
  end

  // Final results, one a cycle
  qid_t final_qid;
  logic [15:0] final_head;

  abx_ras_final u_final (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ready      (ctx_ready),
      .i_code       (ctx_code),
      .i_detail     (ctx_detail),
      .i_addr       (ctx_addr),
      .i_retries    (ctx_retries),
      .i_cycles     (ctx_cycles),
      .i_job        (i_job),
      .o_select     (ctx_select),
      .o_final_valid(o_final_valid),
      .o_final      (o_final),
      .o_release    (o_ctx_release),
      .o_qid        (final_qid),
      .o_head       (final_head)
  );

  // Queue lifecycle
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_comb begin
      q_ctx_busy[q] = 1'b0;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_busy[c] && ctx_qid[c] == qid_t'(q)) begin
          q_ctx_busy[q] = 1'b1;
        end
      end
    end

    assign q_active[q] = q_ctx_busy[q] || !i_q_ring_idle[q] || !i_q_cmpl_idle[q] ||
        i_q_rd_busy[q] || i_q_wr_busy[q];
    assign q_drained[q] = !q_active[q] && log_drained[q];

    // A used-ring write error faults the queue; a status write error is only logged
    assign q_fault[q] = (i_ring_qerr_valid && i_ring_qerr.qid == qid_t'(q)) ||
        (i_cmpl_qerr_valid && i_cmpl_qerr.qid == qid_t'(q) &&
         i_cmpl_qerr.code == LOG_RING_WRITE_ERROR);

    abx_ras_queue u_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_enable       (i_q_cfg[q].enable),
        .i_reset_req    (i_q_reset_req[q]),
        .i_fault        (q_fault[q]),
        .i_quiesce      (i_quiesce),
        .i_active       (q_active[q]),
        .i_drained      (q_drained[q]),
        .i_last_error   (last_error[q]),
        .o_status       (o_q_status[q]),
        .o_locked       (o_q_locked[q]),
        .o_accept_en    (o_q_accept_en[q]),
        .o_stop         (o_q_stop[q]),
        .o_kill         (o_q_kill[q]),
        .o_abort        (q_abort[q]),
        .o_clear        (o_q_clear[q]),
        .o_force_disable(o_q_force_disable[q]),
        .o_error        (o_q_error[q])
    );
  end

  // Error log
  abx_ras_log u_log (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc          (ctx_alloc),
      .i_alloc_qid      (ctx_qid),
      .i_final_valid    (o_final_valid),
      .i_final_ctx      (o_final.ctx),
      .i_final_qid      (final_qid),
      .i_final_head     (final_head),
      .i_final_code     (o_final.code),
      .i_final_addr     (o_final.fault_addr),
      .i_ring_qerr_valid(i_ring_qerr_valid),
      .i_ring_qerr      (i_ring_qerr),
      .i_cmpl_qerr_valid(i_cmpl_qerr_valid),
      .i_cmpl_qerr      (i_cmpl_qerr),
      .i_clear          (o_q_clear),
      .i_done_valid     (i_q_done_valid),
      .i_done_count     (i_q_done_count),
      .o_log_valid      (o_log_valid),
      .i_log_ready      (i_log_ready),
      .o_log            (o_log),
      .o_last_error     (last_error),
      .o_drained        (log_drained)
  );

  // Pass retries on to the counter one a cycle
  localparam int unsigned RETRY_W = $clog2(NUM_CTX + 1);

  logic [  RETRY_W:0] retry_pend_r;
  logic [RETRY_W-1:0] retry_new;

  always_comb begin
    retry_new = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      retry_new = retry_new + RETRY_W'(i_ctx_retry[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_pend_r <= '0;
    end else begin
      retry_pend_r <= retry_pend_r + {1'b0, retry_new} - (RETRY_W + 1)'(retry_pend_r != '0);
    end
  end

  assign o_cnt_retry = retry_pend_r != '0;

  // Global idle
  logic idle_now;
  logic idle_r;

  assign idle_now = i_ring_ctx_idle == '1 && i_ctx_busy == '0 && (&i_q_ring_idle) &&
      (&i_q_cmpl_idle) && i_q_rd_busy == '0 && i_q_wr_busy == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= idle_now;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_assert
    logic open_r;
    logic abort_prev_r;
    logic queue_abort_prev_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= 1'b0;
        abort_prev_r <= 1'b0;
        queue_abort_prev_r <= 1'b0;
      end else begin
        if (ctx_alloc[c]) begin
          open_r <= 1'b1;
        end else if (o_ctx_release[c]) begin
          open_r <= 1'b0;
        end
        abort_prev_r <= o_ctx_abort[c];
        queue_abort_prev_r <= ctx_queue_abort[c];
      end
    end

    // One final per allocated context
    assert property (o_ctx_release[c] |-> open_r);
    assert property (ctx_alloc[c] |-> !open_r);
    // Release in the final's cycle, once every unit is idle
    assert property (o_ctx_release[c] |-> o_final_valid && o_final.ctx == ctx_t'(c) && all_idle[c]);
    // Abort only busy contexts, and without an error of their own only those of a stopped queue
    assert property (o_ctx_abort[c] |-> i_ctx_busy[c]);
    assert property (o_ctx_abort[c] && !abort_prev_r && ctx_code[c] == ST_ABORTED |->
                     queue_abort_prev_r);
  end

  // A queue ends its reset owning no context
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert_queue
    assert property (o_q_clear[q] |-> !q_ctx_busy[q]);
  end

  assert property (retry_pend_r != '1);
`endif

endmodule
