// Queue reset harness

module abx_fv_ras
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_fv_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input ras_choice_t i_choice
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NC = NUM_CTX;
  localparam int unsigned UNITS = 7;
  localparam int unsigned RECS = MAX_JOBS_PER_QUEUE;
  localparam int unsigned REC_W = $clog2(RECS);

  ras_choice_t ch;
  assign ch = i_choice;

  // Error codes a unit can report: never OK, never ABORTED
  function automatic status_e err_pick(logic [3:0] sel);
    case (sel)
      4'd0: return ST_BUDGET;
      4'd1: return ST_CHECKSUM;
      4'd2: return ST_POISON;
      4'd3: return ST_WRITE_ERROR;
      4'd4: return ST_CHAIN_INDEX;
      4'd5: return ST_CHAIN_LENGTH;
      4'd6: return ST_CHAIN_INDIRECT;
      4'd7: return ST_CHAIN_DIRECTION;
      4'd8: return ST_CHAIN_SHORT;
      4'd9: return ST_CHAIN_DBUF;
      4'd10: return ST_CMD_ALIGN;
      4'd11: return ST_CMD_INVALID;
      default: return ST_READ_ERROR;
    endcase
  endfunction

  // Design under test
  q_cfg_t    [NQ-1:0]      q_cfg;
  logic      [NQ-1:0]      q_reset_req;
  logic      [NQ-1:0]      q_locked;
  logic      [NQ-1:0]      q_force_disable;
  q_status_t [NQ-1:0]      q_status;
  logic      [NQ-1:0]      q_error;
  logic      [NQ-1:0]      q_accept_en;
  logic      [NQ-1:0]      q_stop;
  logic      [NQ-1:0]      q_kill;
  logic      [NQ-1:0]      q_clear;
  logic      [NQ-1:0]      q_ring_idle;
  logic      [NQ-1:0]      q_cmpl_idle;
  logic      [NQ-1:0]      q_rd_busy;
  logic      [NQ-1:0]      q_wr_busy;
  logic      [NQ-1:0]      q_done_valid;
  logic      [NQ-1:0][2:0] q_done_count;
  logic                    quiesce;
  logic                    idle;
  job_t      [NC-1:0]      job;
  logic      [NC-1:0]      ctx_busy;
  logic      [UNITS-1:0][NC-1:0] unit_idle;
  logic      [NC-1:0]      retry;
  logic                    stored_valid;
  ctx_t                    stored_ctx;
  logic      [UNITS-1:0]   err_valid;
  job_err_t  [UNITS-1:0]   err;
  logic                    ring_qerr_valid;
  q_err_t                  ring_qerr;
  logic                    cmpl_qerr_valid;
  q_err_t                  cmpl_qerr;
  logic      [NC-1:0]      ctx_abort;
  logic      [NC-1:0]      ctx_release;
  logic                    final_valid;
  result_t                 final_res;
  logic                    log_valid;
  err_log_t                log;
  logic                    cnt_retry;

  abx_ras u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_q_cfg          (q_cfg),
    .i_q_reset_req    (q_reset_req),
    .o_q_locked       (q_locked),
    .o_q_force_disable(q_force_disable),
    .o_q_status       (q_status),
    .o_q_error        (q_error),
    .o_q_accept_en    (q_accept_en),
    .o_q_stop         (q_stop),
    .o_q_kill         (q_kill),
    .o_q_clear        (q_clear),
    .i_q_ring_idle    (q_ring_idle),
    .i_q_cmpl_idle    (q_cmpl_idle),
    .i_q_rd_busy      (q_rd_busy),
    .i_q_wr_busy      (q_wr_busy),
    .i_q_done_valid   (q_done_valid),
    .i_q_done_count   (q_done_count),
    .i_quiesce        (quiesce),
    .o_idle           (idle),
    .i_job            (job),
    .i_ctx_busy       (ctx_busy),
    .i_ctx_run        (ch.run),
    .i_ctx_retry      (retry),
    .i_ring_ctx_idle  (unit_idle[0]),
    .i_seq_ctx_idle   (unit_idle[1]),
    .i_rdma_ctx_idle  (unit_idle[2]),
    .i_wdma_ctx_idle  (unit_idle[3]),
    .i_feed_ctx_idle  (unit_idle[4]),
    .i_acc_ctx_idle   (unit_idle[5]),
    .i_post_ctx_idle  (unit_idle[6]),
    .i_stored_valid   (stored_valid),
    .i_stored_ctx     (stored_ctx),
    .i_walk_fail_valid(err_valid[0]),
    .i_walk_fail      (err[0]),
    .i_ring_qerr_valid(ring_qerr_valid),
    .i_ring_qerr      (ring_qerr),
    .i_cmpl_qerr_valid(cmpl_qerr_valid),
    .i_cmpl_qerr      (cmpl_qerr),
    .i_rdma_err_valid (err_valid[1]),
    .i_rdma_err       (err[1]),
    .i_wdma_err_valid (err_valid[2]),
    .i_wdma_err       (err[2]),
    .i_seq_err_valid  (err_valid[3]),
    .i_seq_err        (err[3]),
    .i_feed_err_valid (err_valid[4]),
    .i_feed_err       (err[4]),
    .i_acc_err_valid  (err_valid[5]),
    .i_acc_err        (err[5]),
    .i_post_err_valid (err_valid[6]),
    .i_post_err       (err[6]),
    .o_ctx_abort      (ctx_abort),
    .o_ctx_release    (ctx_release),
    .o_final_valid    (final_valid),
    .o_final          (final_res),
    .o_log_valid      (log_valid),
    .i_log_ready      (1'b1),
    .o_log            (log),
    .o_cnt_retry      (cnt_retry)
  );

  // Environment state: enables, the ring's job table, unit flags, cmpl records
  logic [NQ-1:0]              enable_r;
  logic                       quiesce_r;
  logic [NC-1:0]              busy_r;
  qid_t [NC-1:0]              qid_r;
  logic [NC-1:0]              budget_r;
  logic [UNITS-1:0][NC-1:0]   sticky_r;
  logic [NC-1:0]              stored_sent_r;
  logic [NQ-1:0]              fault_sent_r;
  logic                       fault_valid_r;
  q_err_t                     fault_r;
  ctx_t [NQ-1:0][RECS-1:0]    rec_ctx_r;
  logic [NQ-1:0][RECS-1:0]    rec_final_r;
  logic [NQ-1:0][REC_W-1:0]   rec_rd_r;
  logic [NQ-1:0][REC_W:0]     rec_count_r;

  // Shadow for the properties
  logic [NQ-1:0]              resetting_r;
  logic [NQ-1:0]              kill_prev_r;
  logic [NC-1:0]              busy_prev_r;
  logic [NC-1:0]              stored_prev_r;
  logic [NC-1:0]              abort_prev_r;
  logic [NC-1:0]              err_prev_r;
  logic [NQ-1:0]              quiet_prev_r;
  logic [NQ-1:0]              owned_prev_r;
  logic [NQ-1:0]              arrive_prev_r;

  logic alloc_fire;
  logic [NQ-1:0] owned;
  logic [NQ-1:0] quiet;
  logic [NC-1:0] err_now;
  logic [NQ-1:0] fault_pick;

  assign quiesce = quiesce_r;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      q_cfg[q] = '0;
      q_cfg[q].enable = enable_r[q];
      q_reset_req[q] = &ch.reset_go[q];
      q_rd_busy[q] = &ch.rd_busy[q];
      q_wr_busy[q] = &ch.wr_busy[q];
      q_ring_idle[q] = ch.ring_idle[q];
    end
  end

  // Allocate a free context for a queue that accepts
  assign alloc_fire = (&ch.alloc_go) && !busy_r[ch.alloc_ctx] && q_accept_en[ch.alloc_qid] &&
      rec_count_r[ch.alloc_qid] < (REC_W + 1)'(RECS);
  assign ctx_busy = busy_r;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      job[c] = '0;
      job[c].qid = qid_r[c];
      job[c].cmd.budget = {31'd0, budget_r[c]};
      job[c].status_valid = 1'b1;
    end
  end

  // Unit idle flags: free, and kept once idle for an aborted or stored context
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_idle[u] = ch.unit_idle[u] | sticky_r[u];
    end
  end

  // Errors only for busy contexts
  always_comb begin
    err_now = '0;
    for (int u = 0; u < UNITS; u++) begin
      err_valid[u] = (&ch.err_go[u]) && busy_r[ch.err_ctx[u]];
      err[u] = '0;
      err[u].ctx = ch.err_ctx[u];
      err[u].code = err_pick(ch.err_code[u]);
      if (err_valid[u]) begin
        err_now[ch.err_ctx[u]] = 1'b1;
      end
    end
  end

  // A pass retry now and then, one a cycle
  always_comb begin
    retry = '0;
    retry[ch.retry_ctx] = (&ch.retry_go) && busy_r[ch.retry_ctx];
  end

  assign stored_valid = (&ch.stored_go) && busy_r[ch.stored_ctx] &&
      !stored_sent_r[ch.stored_ctx];
  assign stored_ctx = ch.stored_ctx;

  // The ring raises one fault per queue until the queue is cleared. It loads its fault
  // register only while the queue is not stopped, so a fault can arrive in the first cycle
  // of a reset, with the ring idle.
  always_comb begin
    fault_pick = '0;
    for (int q = NQ - 1; q >= 0; q--) begin
      if ((&ch.ring_fault_go[q]) && !fault_sent_r[q] && !q_stop[q] && !q_clear[q]) begin
        fault_pick = '0;
        fault_pick[q] = 1'b1;
      end
    end
  end

  assign ring_qerr_valid = fault_valid_r;
  assign ring_qerr = fault_r;

  // Completion unit: records kept per queue in acceptance order. A return takes the run of
  // finished records at the head, as one used.idx write does. A dropped return takes the
  // head alone and never meets a return of its queue.
  logic [NQ-1:0][2:0] run_len;
  logic [NQ-1:0]      ret_fire;
  logic               drop_fire;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      logic stop;
      run_len[q] = '0;
      stop = 1'b0;
      for (int j = 0; j < RECS; j++) begin
        if (!stop && (REC_W + 1)'(j) < rec_count_r[q] &&
            rec_final_r[q][REC_W'(rec_rd_r[q] + REC_W'(j))]) begin
          run_len[q] = 3'(j + 1);
        end else begin
          stop = 1'b1;
        end
      end
      ret_fire[q] = ch.ret_go[q] && run_len[q] != '0;
      q_done_valid[q] = ret_fire[q];
      q_done_count[q] = run_len[q];
    end
  end

  // Status write errors, used-ring errors, dropped returns, from the cycle after the first
  // one out of reset, as they leave a register
  logic cmpl_run_r;

  always_comb begin
    cmpl_qerr_valid = (&ch.cmpl_err_go) && cmpl_run_r;
    cmpl_qerr = '0;
    cmpl_qerr.qid = ch.cmpl_err_qid;
    case (ch.cmpl_err_code)
      2'd0: cmpl_qerr.code = ST_WRITE_ERROR;
      2'd1: cmpl_qerr.code = LOG_NOT_RETURNED;
      default: cmpl_qerr.code = LOG_RING_WRITE_ERROR;
    endcase
    if (cmpl_qerr.code == LOG_NOT_RETURNED &&
        (run_len[ch.cmpl_err_qid] == '0 || ret_fire[ch.cmpl_err_qid])) begin
      cmpl_qerr_valid = 1'b0;
    end
    drop_fire = cmpl_qerr_valid && cmpl_qerr.code == LOG_NOT_RETURNED;
  end

  // Queue faults arriving at the log
  logic [NQ-1:0] ring_arrive;
  logic [NQ-1:0] arrive;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      ring_arrive[q] = ring_qerr_valid && ring_qerr.qid == qid_t'(q);
      arrive[q] = ring_arrive[q] || (cmpl_qerr_valid && cmpl_qerr.qid == qid_t'(q));
    end
  end

  // Records of a queue: one per busy context, then finished ones until returned
  always_comb begin
    owned = '0;
    for (int c = 0; c < NC; c++) begin
      if (busy_r[c]) begin
        owned[qid_r[c]] = 1'b1;
      end
    end
    for (int q = 0; q < NQ; q++) begin
      q_cmpl_idle[q] = !owned[q] && rec_count_r[q] == '0 && !ch.cmpl_busy[q];
      quiet[q] = q_cmpl_idle[q] && q_ring_idle[q] && !q_rd_busy[q] && !q_wr_busy[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      quiesce_r <= 1'b0;
      busy_r <= '0;
      qid_r <= '0;
      budget_r <= '0;
      sticky_r <= '0;
      stored_sent_r <= '0;
      fault_sent_r <= '0;
      fault_valid_r <= 1'b0;
      fault_r <= '0;
      cmpl_run_r <= 1'b0;
      rec_ctx_r <= '0;
      rec_final_r <= '0;
      rec_rd_r <= '0;
      rec_count_r <= '0;
      resetting_r <= '0;
      kill_prev_r <= '0;
      busy_prev_r <= '0;
      stored_prev_r <= '0;
      abort_prev_r <= '0;
      err_prev_r <= '0;
      quiet_prev_r <= '0;
      owned_prev_r <= '0;
      arrive_prev_r <= '0;
    end else begin
      if (&ch.quiesce_go) begin
        quiesce_r <= !quiesce_r;
      end
      cmpl_run_r <= 1'b1;
      fault_valid_r <= fault_pick != '0;
      fault_r <= '0;
      for (int q = 0; q < NQ; q++) begin
        if (fault_pick[q]) begin
          fault_r.qid <= qid_t'(q);
        end
      end
      fault_r.code <= ch.ring_fault_code ? LOG_RING_CORRUPT : LOG_RING_READ_ERROR;
      for (int q = 0; q < NQ; q++) begin
        if (&ch.enable_go[q]) begin
          enable_r[q] <= !enable_r[q];
        end
        if (q_force_disable[q]) begin
          enable_r[q] <= 1'b0;
        end
        if (fault_pick[q]) begin
          fault_sent_r[q] <= 1'b1;
        end
        if (q_clear[q]) begin
          fault_sent_r[q] <= 1'b0;
          resetting_r[q] <= 1'b0;
        end
        if (q_reset_req[q]) begin
          resetting_r[q] <= 1'b1;
        end

        // Keep the completion records: push, finish, return or drop
        begin
          logic push;
          logic [REC_W:0] pop;
          push = alloc_fire && ch.alloc_qid == qid_t'(q);
          pop = ret_fire[q] ? (REC_W + 1)'(run_len[q]) :
              (REC_W + 1)'(drop_fire && ch.cmpl_err_qid == qid_t'(q));
          if (push) begin
            rec_ctx_r[q][REC_W'(rec_rd_r[q] + REC_W'(rec_count_r[q]))] <= ch.alloc_ctx;
            rec_final_r[q][REC_W'(rec_rd_r[q] + REC_W'(rec_count_r[q]))] <= 1'b0;
          end
          for (int i = 0; i < RECS; i++) begin
            if (final_valid && qid_r[final_res.ctx] == qid_t'(q) &&
                (REC_W + 1)'(REC_W'(REC_W'(i) - rec_rd_r[q])) < rec_count_r[q] &&
                !rec_final_r[q][i] && rec_ctx_r[q][i] == final_res.ctx) begin
              rec_final_r[q][i] <= 1'b1;
            end
          end
          rec_rd_r[q] <= rec_rd_r[q] + REC_W'(pop);
          rec_count_r[q] <= rec_count_r[q] + (REC_W + 1)'(push) - pop;
        end
      end
      if (alloc_fire) begin
        busy_r[ch.alloc_ctx] <= 1'b1;
        qid_r[ch.alloc_ctx] <= ch.alloc_qid;
        budget_r[ch.alloc_ctx] <= ch.alloc_budget;
      end
      if (stored_valid) begin
        stored_sent_r[stored_ctx] <= 1'b1;
      end
      for (int c = 0; c < NC; c++) begin
        for (int u = 0; u < UNITS; u++) begin
          if ((ctx_abort[c] || stored_sent_r[c]) && unit_idle[u][c]) begin
            sticky_r[u][c] <= 1'b1;
          end
        end
        if (ctx_release[c]) begin
          busy_r[c] <= 1'b0;
          stored_sent_r[c] <= 1'b0;
          for (int u = 0; u < UNITS; u++) begin
            sticky_r[u][c] <= 1'b0;
          end
        end
      end
      kill_prev_r <= q_kill;
      busy_prev_r <= busy_r;
      stored_prev_r <= stored_sent_r;
      abort_prev_r <= ctx_abort;
      err_prev_r <= err_now;
      quiet_prev_r <= quiet;
      owned_prev_r <= owned;
      arrive_prev_r <= arrive;
    end
  end

  // Property terms
  logic [NC-1:0] rel_open;
  logic [NC-1:0] rel_idle;
  logic          final_one;
  logic [NC-1:0] abort_owned;
  logic [NC-1:0] abort_cause;
  logic [NC-1:0] abort_queue;
  logic [NQ-1:0] clear_quiet;
  logic [NQ-1:0] clear_reset;
  logic [NQ-1:0] clear_fault;

  always_comb begin
    final_one = final_valid == (ctx_release != '0) &&
        (ctx_release & (ctx_release - 1'b1)) == '0 &&
        (!final_valid || ctx_release[final_res.ctx]);
    for (int c = 0; c < NC; c++) begin
      logic rise;
      rise = ctx_abort[c] && !abort_prev_r[c];
      rel_open[c] = !ctx_release[c] || busy_r[c];
      rel_idle[c] = !ctx_release[c] || (&{unit_idle[0][c], unit_idle[1][c], unit_idle[2][c],
                                         unit_idle[3][c], unit_idle[4][c], unit_idle[5][c],
                                         unit_idle[6][c]});
      abort_owned[c] = !(kill_prev_r[qid_r[c]] && busy_prev_r[c] && busy_r[c] &&
                         !stored_prev_r[c]) || ctx_abort[c];
      abort_cause[c] = !rise || kill_prev_r[qid_r[c]] || err_prev_r[c] ||
          u_dut.ctx_code[c] == ST_BUDGET;
      abort_queue[c] = !(rise && u_dut.ctx_code[c] == ST_ABORTED) || kill_prev_r[qid_r[c]];
    end
    for (int q = 0; q < NQ; q++) begin
      clear_quiet[q] = !q_clear[q] || (quiet_prev_r[q] && !owned_prev_r[q] && !owned[q]);
      clear_reset[q] = !q_clear[q] || resetting_r[q];
      clear_fault[q] = !q_clear[q] || !arrive_prev_r[q];
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_final_one : assert (final_one);
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_ctx_check
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_release_open : assert (rel_open[c]);
        a_release_idle : assert (rel_idle[c]);
        a_abort_owned : assert (abort_owned[c]);
        a_abort_cause : assert (abort_cause[c]);
        a_abort_queue : assert (abort_queue[c]);
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue_check
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_clear_quiet : assert (clear_quiet[q]);
        a_clear_reset : assert (clear_reset[q]);
        a_clear_fault : assert (clear_fault[q]);
        c_reset_done : cover (q_clear[q] && owned_prev_r != '0);
        c_fault_in_reset : cover (ring_arrive[q] && q_stop[q] && quiet[q]);
      end
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_final_one :
  assert property (final_valid |-> ctx_release[final_res.ctx] && $onehot(ctx_release));
  a_release_final :
  assert property (ctx_release != '0 |-> final_valid);

  for (genvar c = 0; c < NC; c++) begin : g_ctx_sva
    a_release_open :
    assert property (ctx_release[c] |-> busy_r[c]);
    a_release_idle :
    assert property (ctx_release[c] |-> rel_idle[c]);
    a_abort_owned :
    assert property (kill_prev_r[qid_r[c]] && busy_prev_r[c] && busy_r[c] && !stored_prev_r[c]
                     |-> ctx_abort[c]);
    a_abort_cause :
    assert property (ctx_abort[c] && !abort_prev_r[c] |-> kill_prev_r[qid_r[c]] ||
                     err_prev_r[c] || u_dut.ctx_code[c] == ST_BUDGET);
    a_abort_queue :
    assert property (ctx_abort[c] && !abort_prev_r[c] && u_dut.ctx_code[c] == ST_ABORTED |->
                     kill_prev_r[qid_r[c]]);
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue_sva
    a_clear_quiet :
    assert property (q_clear[q] |-> quiet_prev_r[q] && !owned_prev_r[q] && !owned[q]);
    a_clear_reset :
    assert property (q_clear[q] |-> resetting_r[q]);
    a_clear_fault :
    assert property (q_clear[q] |-> !arrive_prev_r[q]);
    c_reset_done :
    cover property (q_clear[q] && owned_prev_r != '0);
    c_fault_in_reset :
    cover property (ring_arrive[q] && q_stop[q] && quiet[q]);
  end

  // Count the events a random run reached
  int unsigned n_clear;
  int unsigned n_abort;
  int unsigned n_final;
  int unsigned n_fault;
  int unsigned n_return;
  int unsigned n_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_clear <= 0;
      n_abort <= 0;
      n_final <= 0;
      n_fault <= 0;
      n_return <= 0;
      n_drop <= 0;
    end else begin
      n_clear <= n_clear + $countones(q_clear);
      n_abort <= n_abort + $countones(ctx_abort & ~abort_prev_r);
      n_final <= n_final + 32'(final_valid);
      n_fault <= n_fault + $countones(q_error);
      n_return <= n_return + $countones(ret_fire);
      n_drop <= n_drop + 32'(drop_fire);
    end
  end

  final begin
    $display("events: %0d finals, %0d aborts, %0d needs-reset entries, %0d reset ends, %0d returns, %0d dropped returns",
             n_final, n_abort, n_fault, n_clear, n_return, n_drop);
  end
`endif

endmodule
