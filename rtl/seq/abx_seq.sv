// Tile sequencer

module abx_seq
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_seq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [NUM_QUEUES-1:0] i_disp_valid,
    input  ctx_t     [NUM_QUEUES-1:0] i_disp_ctx,
    output logic     [NUM_QUEUES-1:0] o_disp_take,
    input  job_t     [   NUM_CTX-1:0] i_job,
    output logic                      o_ld_valid,
    input  logic                      i_ld_ready,
    output ld_req_t                   o_ld,
    input  logic                      i_ld_done_valid,
    input  logic     [  LD_TAG_W-1:0] i_ld_done_tag,
    output logic                      o_pass_valid,
    input  logic                      i_feed_ready,
    input  logic                      i_acc_ready,
    output pass_t                     o_pass,
    input  logic                      i_pass_done_valid,
    input  logic     [ PASS_ID_W-1:0] i_pass_done_id,
    input  logic                      i_pass_done_bad,
    input  logic                      i_stored_valid,
    input  ctx_t                      i_stored_ctx,
    input  logic                      i_vec_release_valid,
    input  logic                      i_vec_release_half,
    input  logic     [   NUM_CTX-1:0] i_ctx_abort,
    input  logic     [   NUM_CTX-1:0] i_ctx_read_shown,
    output logic     [   NUM_CTX-1:0] o_ctx_idle,
    output logic     [   NUM_CTX-1:0] o_ctx_run,
    output logic     [   NUM_CTX-1:0] o_ctx_retry,
    output logic                      o_err_valid,
    output job_err_t                  o_err
);

  // Dispatch
  logic     [ NUM_QUEUES-1:0] eligible;
  logic     [ NUM_QUEUES-1:0] grant;
  logic     [    QUEUE_W-1:0] grant_idx;
  logic                       grant_valid;
  logic                       take;
  ctx_t                       take_ctx;
  logic     [ NUM_QUEUES-1:0] queue_open;

  // Per-context job state
  logic     [    NUM_CTX-1:0] pending_r;
  logic     [    NUM_CTX-1:0] pending_nxt;
  qid_t                       pending_qid_r     [NUM_CTX];
  logic     [    NUM_CTX-1:0] started_r;
  logic     [    NUM_CTX-1:0] started_nxt;
  logic     [    NUM_CTX-1:0] start_now;
  logic     [    NUM_CTX-1:0] passed_r;
  logic     [    NUM_CTX-1:0] abort_r;
  logic     [    NUM_CTX-1:0] failed_r;
  logic     [    NUM_CTX-1:0] halt;
  logic                       fail_valid;
  ctx_t                       fail_ctx;
  logic     [    NUM_CTX-1:0] release_seen;
  logic     [    NUM_CTX-1:0] loads_active;
  logic     [    NUM_CTX-1:0] buffers_held;
  logic     [    NUM_CTX-1:0] run_r;

  // Loader
  logic                       load_busy;
  logic                       load_waiting;
  ctx_t                       load_ctx;
  logic                       claim_valid;
  logic                       claim_half;
  logic                       claim_vec;
  step_t                      claim_step;
  logic                       unhold_valid;
  logic                       unhold_vec;
  logic                       ld_all_valid;
  logic                       ld_all_half;
  logic                       commit_valid;
  logic     [   LD_TAG_W-1:0] commit_tag;

  // Panel halves
  logic     [     HALVES-1:0] half_busy_r;
  step_t    [     HALVES-1:0] half_step_r;
  logic     [     HALVES-1:0] half_ld_all_r;
  logic     [PANEL_KINDS-1:0] half_ld_out_r     [ HALVES];
  logic     [     HALVES-1:0] half_issued_r;
  logic     [ PASS_CNT_W-1:0] half_cnt_r        [ HALVES];
  logic     [     HALVES-1:0] half_free;
  logic     [     HALVES-1:0] half_ready;
  logic     [     HALVES-1:0] half_open;
  logic     [     HALVES-1:0] half_retire;
  logic     [     HALVES-1:0] half_dead_r;
  logic     [     HALVES-1:0] half_stop;
  logic     [     HALVES-1:0] half_spent;

  // Vector halves
  logic     [     HALVES-1:0] vec_busy_r;
  ctx_t                       vec_ctx_r         [ HALVES];
  logic     [     HALVES-1:0] vec_hold_r;
  logic     [     HALVES-1:0] vec_post_r;
  logic     [  VEC_KINDS-1:0] vec_ld_out_r      [ HALVES];
  logic     [     HALVES-1:0] vec_free;
  logic     [     HALVES-1:0] vec_loaded;
  logic     [     HALVES-1:0] vec_used;
  logic     [     HALVES-1:0] vec_retire;
  logic     [     HALVES-1:0] vec_dead_r;
  logic     [     HALVES-1:0] vec_spent;

  // Pass issue
  logic                       issue_half;
  logic     [    NUM_CTX-1:0] issue_ahead;
  logic                       issue_done_valid;
  logic                       issue_done_half;
  logic     [     HALVES-1:0] cnt_inc;
  logic     [     HALVES-1:0] cnt_dec_done;
  logic     [     HALVES-1:0] cnt_dec_drop;
  logic     [    NUM_CTX-1:0] pass_ctx_busy;
  logic                       pass_commit_valid;
  logic                       pass_commit_half;
  ctx_t                       pass_commit_ctx;

  // Load completion
  logic                       done_idx;
  ld_kind_e                   done_kind;

  // Hold an ordered job until every earlier job of its queue has been stored or released
  always_comb begin
    queue_open = '1;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (pending_r[ctx]) begin
        queue_open[pending_qid_r[ctx]] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      eligible[queue] = i_disp_valid[queue] && !i_ctx_abort[i_disp_ctx[queue]] &&
          (!i_job[i_disp_ctx[queue]].cmd.fmt.ordered || queue_open[queue]);
    end
  end

  // Take jobs round robin across queues
  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_disp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (eligible),
      .i_accept   (take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign take = grant_valid && !load_busy;
  assign take_ctx = i_disp_ctx[grant_idx];
  assign o_disp_take = take ? grant : '0;

  // Walk the loop nest and issue loads
  abx_seq_load u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (take),
      .i_start_ctx   (take_ctx),
      .i_job         (i_job),
      .i_ctx_abort   (halt),
      .o_busy        (load_busy),
      .o_waiting     (load_waiting),
      .o_ctx         (load_ctx),
      .i_half_free   (half_free),
      .i_vec_free    (vec_free),
      .o_claim_valid (claim_valid),
      .o_claim_half  (claim_half),
      .o_claim_vec   (claim_vec),
      .o_claim_step  (claim_step),
      .o_unhold_valid(unhold_valid),
      .o_unhold_vec  (unhold_vec),
      .o_ld_all_valid(ld_all_valid),
      .o_ld_all_half (ld_all_half),
      .o_commit_valid(commit_valid),
      .o_commit_tag  (commit_tag),
      .o_ld_valid    (o_ld_valid),
      .i_ld_ready    (i_ld_ready),
      .o_ld          (o_ld)
  );

  // Issue passes and retries
  abx_seq_issue u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_step            (half_step_r),
      .i_half_open       (half_open),
      .i_half_ready      (half_ready),
      .i_half_stop       (half_stop),
      .o_cur_half        (issue_half),
      .o_issue_done_valid(issue_done_valid),
      .o_issue_done_half (issue_done_half),
      .o_cnt_inc         (cnt_inc),
      .o_cnt_dec_done    (cnt_dec_done),
      .o_cnt_dec_drop    (cnt_dec_drop),
      .o_pass_valid      (o_pass_valid),
      .i_feed_ready      (i_feed_ready),
      .i_acc_ready       (i_acc_ready),
      .o_pass            (o_pass),
      .i_pass_done_valid (i_pass_done_valid),
      .i_pass_done_id    (i_pass_done_id),
      .i_pass_done_bad   (i_pass_done_bad),
      .i_ctx_abort       (halt),
      .o_ctx_busy        (pass_ctx_busy),
      .o_commit_valid    (pass_commit_valid),
      .o_commit_half     (pass_commit_half),
      .o_commit_ctx      (pass_commit_ctx),
      .o_ctx_retry       (o_ctx_retry),
      .o_fail_valid      (fail_valid),
      .o_fail_ctx        (fail_ctx),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err)
  );

  // Decode a load completion
  assign done_idx  = tag_idx(i_ld_done_tag[KIND_W:0]);
  assign done_kind = tag_kind(i_ld_done_tag[KIND_W-1:0]);

  // Tags use the kind and one buffer bit, the rest is spare
  logic unused_tag_bits;
  assign unused_tag_bits = ^{i_ld_done_tag[LD_TAG_W-1:KIND_W+1], commit_tag[LD_TAG_W-1:KIND_W+1]};

  // Panel half state
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      logic vector_ok;
      vector_ok = !half_step_r[half].vec_en || vec_loaded[half_step_r[half].vec_idx];
      half_ready[half] = half_busy_r[half] && half_ld_all_r[half] &&
          (half_ld_out_r[half] == '0) && vector_ok;
      half_open[half] = half_busy_r[half] && !half_issued_r[half];
      half_retire[half] = half_busy_r[half] && half_ld_all_r[half] &&
          (half_ld_out_r[half] == '0) && half_issued_r[half] && (half_cnt_r[half] == '0);
      half_free[half] = !half_busy_r[half];
      half_stop[half] = half_dead_r[half] || halt[half_step_r[half].ctx];
      half_spent[half] = half_dead_r[half] && half_ld_all_r[half] && (half_ld_out_r[half] == '0);
    end
  end

  // Mark the halves of a stopped job dead. A dead half no longer names its context, which can
  // then be released and reused while the half waits for the issue pointer to pass it, because
  // halves must be issued in the order they were claimed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_dead_r <= '0;
      vec_dead_r  <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if ((claim_valid && claim_half == half[0]) || half_retire[half]) begin
          half_dead_r[half] <= 1'b0;
        end else if (half_busy_r[half] && halt[half_step_r[half].ctx]) begin
          half_dead_r[half] <= 1'b1;
        end
        if ((claim_valid && claim_vec && claim_step.vec_idx == half[0]) || vec_retire[half]) begin
          vec_dead_r[half] <= 1'b0;
        end else if (vec_busy_r[half] && halt[vec_ctx_r[half]]) begin
          vec_dead_r[half] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_busy_r   <= '0;
      half_ld_all_r <= '0;
      half_issued_r <= '0;
      for (int half = 0; half < HALVES; half++) begin
        half_ld_out_r[half] <= '0;
        half_cnt_r[half] <= '0;
      end
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        logic [PANEL_KINDS-1:0] set_bits;
        logic [PANEL_KINDS-1:0] clear_bits;
        set_bits   = '0;
        clear_bits = '0;
        if (commit_valid && !is_vec_kind(
                tag_kind(commit_tag[KIND_W-1:0])
            ) && tag_idx(
                commit_tag[KIND_W:0]
            ) == half[0]) begin
          set_bits = panel_bit(tag_kind(commit_tag[KIND_W-1:0]));
        end
        if (i_ld_done_valid && !is_vec_kind(done_kind) && done_idx == half[0]) begin
          clear_bits = panel_bit(done_kind);
        end
        half_ld_out_r[half] <= (half_ld_out_r[half] & ~clear_bits) | set_bits;
        half_cnt_r[half] <= half_cnt_r[half] + PASS_CNT_W'(cnt_inc[half]) -
            PASS_CNT_W'(cnt_dec_done[half]) - PASS_CNT_W'(cnt_dec_drop[half]);
        if (half_retire[half]) begin
          half_busy_r[half] <= 1'b0;
        end
        if (claim_valid && claim_half == half[0]) begin
          half_busy_r[half]   <= 1'b1;
          half_ld_all_r[half] <= 1'b0;
          half_issued_r[half] <= 1'b0;
        end
        if (ld_all_valid && ld_all_half == half[0]) begin
          half_ld_all_r[half] <= 1'b1;
        end
        if (issue_done_valid && issue_done_half == half[0]) begin
          half_issued_r[half] <= 1'b1;
        end
      end
    end
  end

  // K step of each half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_step_r <= '0;
    end else if (claim_valid) begin
      half_step_r[claim_half] <= claim_step;
    end
  end

  // Vector half state
  always_comb begin
    for (int vec = 0; vec < HALVES; vec++) begin
      vec_used[vec] = 1'b0;
      for (int half = 0; half < HALVES; half++) begin
        if (half_busy_r[half] && half_step_r[half].vec_en && half_step_r[half].vec_idx == vec[0])
        begin
          vec_used[vec] = 1'b1;
        end
      end
      vec_loaded[vec] = vec_busy_r[vec] && (vec_ld_out_r[vec] == '0);
      vec_retire[vec] = vec_loaded[vec] && !vec_hold_r[vec] && !vec_used[vec] && !vec_post_r[vec];
      vec_free[vec]   = !vec_busy_r[vec];
      vec_spent[vec]  = vec_dead_r[vec] && (vec_ld_out_r[vec] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_busy_r <= '0;
      vec_hold_r <= '0;
      vec_post_r <= '0;
      for (int vec = 0; vec < HALVES; vec++) begin
        vec_ctx_r[vec] <= '0;
        vec_ld_out_r[vec] <= '0;
      end
    end else begin
      for (int vec = 0; vec < HALVES; vec++) begin
        logic [VEC_KINDS-1:0] set_bits;
        logic [VEC_KINDS-1:0] clear_bits;
        set_bits   = '0;
        clear_bits = '0;
        if (commit_valid && is_vec_kind(
                tag_kind(commit_tag[KIND_W-1:0])
            ) && tag_idx(
                commit_tag[KIND_W:0]
            ) == vec[0]) begin
          set_bits = vec_bit(tag_kind(commit_tag[KIND_W-1:0]));
        end
        if (i_ld_done_valid && is_vec_kind(done_kind) && done_idx == vec[0]) begin
          clear_bits = vec_bit(done_kind);
        end
        vec_ld_out_r[vec] <= (vec_ld_out_r[vec] & ~clear_bits) | set_bits;
        if (vec_retire[vec]) begin
          vec_busy_r[vec] <= 1'b0;
        end
        // Post-processing releases a half once it has read its last line
        if ((i_vec_release_valid && i_vec_release_half == vec[0]) || halt[vec_ctx_r[vec]]) begin
          vec_post_r[vec] <= 1'b0;
        end
        if (claim_valid && claim_vec && claim_step.vec_idx == vec[0]) begin
          vec_busy_r[vec] <= 1'b1;
          vec_hold_r[vec] <= 1'b1;
          vec_post_r[vec] <= 1'b1;
          vec_ctx_r[vec]  <= claim_step.ctx;
        end
        if (unhold_valid && unhold_vec == vec[0]) begin
          vec_hold_r[vec] <= 1'b0;
        end
      end
    end
  end

  // Stop a job at its second mismatch without waiting for the abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= '0;
    end else begin
      if (fail_valid) begin
        failed_r[fail_ctx] <= 1'b1;
      end
      if (take) begin
        failed_r[take_ctx] <= 1'b0;
      end
    end
  end

  assign halt = i_ctx_abort | failed_r;

  // Job bookkeeping per context
  assign release_seen = abort_r & ~i_ctx_abort;

  always_comb begin
    pending_nxt = pending_r & ~release_seen;
    if (i_stored_valid) begin
      pending_nxt[i_stored_ctx] = 1'b0;
    end
    if (take) begin
      pending_nxt[take_ctx] = 1'b1;
    end
  end

  // A job starts with its first operand read on the memory port
  always_comb begin
    started_nxt = (started_r | i_ctx_read_shown) & pending_r;
    if (take) begin
      started_nxt[take_ctx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      started_r <= '0;
      passed_r  <= '0;
      abort_r   <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        pending_qid_r[ctx] <= '0;
      end
    end else begin
      abort_r   <= i_ctx_abort;
      pending_r <= pending_nxt;
      started_r <= started_nxt;
      passed_r  <= passed_r & pending_r;
      if (pass_commit_valid) begin
        passed_r[pass_commit_ctx] <= 1'b1;
      end
      if (take) begin
        pending_qid_r[take_ctx] <= grant_idx;
        passed_r[take_ctx] <= 1'b0;
      end
    end
  end

  // Contexts with loads in flight or buffers held
  always_comb begin
    loads_active = '0;
    buffers_held = '0;
    if (load_busy) begin
      buffers_held[load_ctx] = 1'b1;
      if (!load_waiting) begin
        loads_active[load_ctx] = 1'b1;
      end
    end
    for (int half = 0; half < HALVES; half++) begin
      if (half_busy_r[half] && !half_spent[half]) begin
        buffers_held[half_step_r[half].ctx] = 1'b1;
        if (half_ld_out_r[half] != '0) begin
          loads_active[half_step_r[half].ctx] = 1'b1;
        end
      end
      if (vec_busy_r[half] && !vec_spent[half]) begin
        buffers_held[vec_ctx_r[half]] = 1'b1;
        if (vec_ld_out_r[half] != '0) begin
          loads_active[vec_ctx_r[half]] = 1'b1;
        end
      end
    end
  end

  // Contexts queued behind another job's passes
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      issue_ahead[ctx] = ((pass_ctx_busy & ~(NUM_CTX'(1) << ctx)) != '0) ||
          (half_open[issue_half] && !half_stop[issue_half] &&
           half_step_r[issue_half].ctx != ctx_t'(ctx));
    end
  end

  // Run the budget clock from the first operand read, except while loaded and waiting for the
  // array. The read engine's report is registered at its source and runs the clock in its own
  // cycle, so the count starts in the cycle in which the read shows at the port.
  assign start_now = i_ctx_read_shown & pending_r & ~started_r & ~i_ctx_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= pending_nxt & started_nxt & ~i_ctx_abort & (passed_r | loads_active | ~issue_ahead);
    end
  end

  assign o_ctx_run  = run_r | start_now;
  assign o_ctx_idle = ~(buffers_held | pass_ctx_busy);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold until taken
  assert property (o_ld_valid && !i_ld_ready |=> o_ld_valid && $stable(o_ld));
  assert property (o_pass_valid && !(i_feed_ready && i_acc_ready) |=> o_pass_valid && $stable(
      o_pass
  ));

  // Dispatch takes one offered job
  assert property ($onehot0(o_disp_take));
  assert property ((o_disp_take & ~i_disp_valid) == '0);

  // A half is claimed only when free, and loaded only while nothing reads it
  assert property (claim_valid |-> !half_busy_r[claim_half]);
  assert property (claim_valid && claim_vec |-> !vec_busy_r[claim_step.vec_idx]);
  for (genvar half = 0; half < HALVES; half++) begin : g_half_check
    assert property (commit_valid && !is_vec_kind(
        tag_kind(commit_tag[KIND_W-1:0])
    ) && tag_idx(
        commit_tag[KIND_W:0]
    ) == half[0] |-> half_busy_r[half] && !half_ld_all_r[half] && !half_issued_r[half] &&
        half_cnt_r[half] == '0);
    assert property (commit_valid && !is_vec_kind(
        tag_kind(commit_tag[KIND_W-1:0])
    ) && tag_idx(
        commit_tag[KIND_W:0]
    ) == half[0] |-> (half_ld_out_r[half] & panel_bit(
        tag_kind(commit_tag[KIND_W-1:0])
    )) == '0);
    assert property (i_ld_done_valid && !is_vec_kind(
        done_kind
    ) && done_idx == half[0] |-> (half_ld_out_r[half] & panel_bit(
        done_kind
    )) != '0);
    assert property (half_retire[half] |-> !(claim_valid && claim_half == half[0]));
    assert property (cnt_inc[half] |-> half_cnt_r[half] != '1);
    assert property (cnt_dec_done[half] || cnt_dec_drop[half] |-> half_cnt_r[half] != '0);
    assert property (!half_busy_r[half] |-> half_cnt_r[half] == '0 && half_ld_out_r[half] == '0);
  end

  // A vector half is loaded only while no pass of its super-tile is out
  for (genvar vec = 0; vec < HALVES; vec++) begin : g_vec_check
    assert property (commit_valid && is_vec_kind(
        tag_kind(commit_tag[KIND_W-1:0])
    ) && tag_idx(
        commit_tag[KIND_W:0]
    ) == vec[0] |-> vec_busy_r[vec]);
    for (genvar half = 0; half < HALVES; half++) begin : g_user
      assert property (commit_valid && is_vec_kind(
          tag_kind(commit_tag[KIND_W-1:0])
      ) && tag_idx(
          commit_tag[KIND_W:0]
      ) == vec[0] && half_busy_r[half] && half_step_r[half].vec_en &&
          half_step_r[half].vec_idx == vec[0] |-> !half_issued_r[half] && half_cnt_r[half] == '0);
    end
    assert property (i_ld_done_valid && is_vec_kind(
        done_kind
    ) && done_idx == vec[0] |-> (vec_ld_out_r[vec] & vec_bit(
        done_kind
    )) != '0);
  end

  // A pass reads only a loaded half, never one of a stopped job
  assert property (pass_commit_valid |-> half_ready[pass_commit_half]);
  assert property (pass_commit_valid |-> !half_dead_r[pass_commit_half]);

  // Only busy halves are dead
  for (genvar half = 0; half < HALVES; half++) begin : g_dead_check
    assert property (half_dead_r[half] |-> half_busy_r[half]);
    assert property (vec_dead_r[half] |-> vec_busy_r[half]);
  end

  // Post-processing releases only a vector half it was given
  assert property (i_vec_release_valid |-> vec_busy_r[i_vec_release_half] &&
                   vec_post_r[i_vec_release_half]);

  // The budget clock runs only for a job this unit holds or stores
  assert property (o_ctx_run != '0 |-> (o_ctx_run & ~pending_r) == '0);

  // Operand reads belong to jobs this unit holds, one a cycle, never to a job being taken
  assert property ($onehot0(i_ctx_read_shown));
  assert property ((i_ctx_read_shown & ~pending_r) == '0);
  assert property (take |-> !i_ctx_read_shown[take_ctx]);

  // The budget clock never runs for a job before its first operand read has shown
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_run_check
    assert property (o_ctx_run[ctx] |-> started_r[ctx] || i_ctx_read_shown[ctx]);
    assert property ($rose(started_r[ctx]) |-> $past(i_ctx_read_shown[ctx]));
    assert property (start_now[ctx] |-> loads_active[ctx]);
  end
`endif

endmodule
