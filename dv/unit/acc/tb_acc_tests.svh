// Accumulator test list

// A random job of one format with random shape and K steps
task automatic random_job(fmt_in_e fmt, int max_steps, bit short_k);
  int tiles_m;
  int tiles_n;
  int k_steps;
  int k_last;
  tiles_m = $urandom_range(1, TILES_M);
  tiles_n = $urandom_range(1, TILES_N);
  k_steps = $urandom_range(1, max_steps);
  k_last  = short_k ? $urandom_range(1, 40) : $urandom_range(1, K_STEP);
  run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, tiles_m, tiles_n, $urandom_range(
          1, ARRAY_ROWS), $urandom_range(1, ARRAY_COLS), k_steps, k_last, FAULT_NONE, 0);
endtask

// Jobs of one format, back to back
task automatic run_format(string name, fmt_in_e fmt, int jobs, int max_steps, bit short_k);
  int bad_before;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  for (int j = 0; j < jobs; j++) begin
    random_job(fmt, max_steps, short_k);
  end
  drain_passes(name);
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// A fault the unit must turn into a bad pass, recovered by one retry
task automatic run_fault(string name, fmt_in_e fmt, fault_e fault, bit single = 1'b0);
  int bad_before;
  int bad_passes_before;
  int pulses_before;
  bit preload_fault;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  bad_passes_before = bad_passes;
  pulses_before = cksum_pulses;
  preload_fault = fault inside {FAULT_PRE_ROW, FAULT_PRE_ROW_HELD, FAULT_PRE_SHADOW, FAULT_PRE_OUT};
  if (single) begin
    // The job's only pass, so no later pass can push it along
    run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, 1, 1, $urandom_range(1, ARRAY_ROWS),
            $urandom_range(1, ARRAY_COLS), 1, $urandom_range(1, K_STEP), fault, 0);
  end else if (preload_fault) begin
    // Preload every row, so the preload lasts past the moment of the upset
    run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, $urandom_range(1, TILES_M), $urandom_range(
            1, TILES_N), ARRAY_ROWS, $urandom_range(1, ARRAY_COLS), 2, $urandom_range(1, K_STEP),
            fault, 1);
  end else begin
    run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, $urandom_range(1, TILES_M), $urandom_range(
            1, TILES_N), $urandom_range(1, ARRAY_ROWS), $urandom_range(1, ARRAY_COLS), 2,
            $urandom_range(1, K_STEP), fault, 1);
  end
  drain_passes(name);
  repeat (4) @(posedge i_clk);
  if (bad_passes != bad_passes_before + 1 || cksum_pulses != pulses_before + 1) begin
    outcome_bad++;
    $display("ERROR %s: %0d bad passes and %0d mismatch pulses, expected one each", name,
             bad_passes - bad_passes_before, cksum_pulses - pulses_before);
  end
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// A fault that fails the job with an error code; the context is then aborted
task automatic run_error(string name, fmt_in_e fmt, fault_e fault, int k_steps, int fault_step,
                         status_e code, logic [7:0] detail);
  int   bad;
  int   start;
  int   errs_before;
  int   bad_before;
  ctx_t ctx;
  bit   seen;
  bad = 0;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  errs_before = err_log.size();
  ctx = ctx_t'($urandom_range(0, NUM_CTX - 1));
  fork
    run_job(ctx, fmt, $urandom_range(1, TILES_M), $urandom_range(1, TILES_N), ARRAY_ROWS,
            $urandom_range(1, ARRAY_COLS), k_steps, $urandom_range(1, K_STEP), fault, fault_step);
  join_none
  start = cycle;
  seen  = 1'b0;
  while (!seen && cycle - start < TIMEOUT) begin
    @(posedge i_clk);
    for (int i = errs_before; i < err_log.size(); i++) begin
      if (err_log[i].ctx == ctx && err_log[i].code == code && err_log[i].detail == detail) begin
        seen = 1'b1;
      end
    end
  end
  if (!seen) begin
    bad++;
    $display("ERROR %s: no error %s detail %0d for context %0d", name, code.name(), detail, ctx);
  end
  abort_ctx(ctx);
  wait fork;
  drain_passes(name);
  job_stop[ctx] = 1'b0;
  poison_line.delete();
  err_log.delete();
  report(name, bad + done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Abort a job in the middle, then run another job on the same context
task automatic run_abort(string name, fmt_in_e fmt);
  int   bad_before;
  ctx_t ctx;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  ctx = ctx_t'($urandom_range(0, NUM_CTX - 1));
  fork
    run_job(ctx, fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS, 3, K_STEP, FAULT_NONE, 0);
  join_none
  repeat ($urandom_range(200, 2000)) @(posedge i_clk);
  abort_ctx(ctx);
  wait fork;
  drain_passes(name);
  job_stop[ctx] = 1'b0;
  run_job(ctx, fmt, 1, 1, ARRAY_ROWS, ARRAY_COLS, 2, 40, FAULT_NONE, 0);
  drain_passes(name);
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Drop a queued pass of an aborted job as the feeder does, then run clean passes
// in both slots
task automatic run_skip(string name, fmt_in_e fmt);
  int      bad_before;
  int      start;
  ctx_t    ctx;
  ctx_t    other;
  pass_rec first;
  pass_rec dropped;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  ctx = ctx_t'($urandom_range(0, NUM_CTX - 1));
  other = ctx + 1'b1;

  // Queue a clean pass, then one of the job to abort
  first = make_pass(other, fmt, 0, ARRAY_ROWS, ARRAY_COLS, K_STEP, 1'b1, 1'b1, 0, 0, 1'b1, 1'b1);
  issue(first, 1'b0);
  dropped = make_pass(ctx, fmt, 1, ARRAY_ROWS, ARRAY_COLS, K_STEP, 1'b1, 1'b1, 0, 0, 1'b1, 1'b1);
  dropped.dropped = 1'b1;
  issue(dropped, 1'b0);
  start = cycle;
  while (!dropped.accepted && cycle - start < TIMEOUT) @(posedge i_clk);
  if (!dropped.accepted) begin
    outcome_bad++;
    $display("ERROR %s: the pass to drop was never accepted", name);
  end

  // Abort its job and report the drop
  fork
    abort_ctx(ctx);
  join_none
  repeat (2) @(negedge i_clk);
  $display("%s: dropping pass %0d of context %0d", name, dropped.pass.id, ctx);
  i_skip_valid = 1'b1;
  i_skip_seq   = dropped.pass.id[PASS_SEQ_W-1:0];
  @(negedge i_clk);
  i_skip_valid = 1'b0;
  wait fork;
  job_stop[ctx] = 1'b0;

  // Clean passes on two tiles, so both slots are busy again
  run_job(other, fmt, 1, 2, ARRAY_ROWS, ARRAY_COLS, 2, K_STEP, FAULT_NONE, 0);
  drain_passes(name);
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// A drop report naming a pass of a live job, as an upset would send it, is ignored and the
// pass ends exact
task automatic run_false_skip(string name, fmt_in_e fmt);
  int      bad_before;
  int      start;
  pass_rec live;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  live = make_pass(
      ctx_t'($urandom_range(
          0, NUM_CTX - 1
      )),
      fmt,
      0,
      ARRAY_ROWS,
      ARRAY_COLS,
      K_STEP,
      1'b1,
      1'b1,
      0,
      0,
      1'b1,
      1'b1
  );
  issue(live, 1'b0);
  start = cycle;
  while (!live.accepted && cycle - start < TIMEOUT) @(posedge i_clk);
  if (!live.accepted) begin
    outcome_bad++;
    $display("ERROR %s: the pass was never accepted", name);
  end

  // Send the false report with the unit's protocol assertion off for its one cycle.
  // The simulator turns off every assertion whatever scope $assertoff names, so the
  // window is kept to that cycle.
  @(negedge i_clk);
  if (u_dut.u_slots.ctl.state[live.slot] != abx_acc_pkg::SL_RUN) begin
    outcome_bad++;
    $display("ERROR %s: pass %0d is not waiting for drains", name, live.pass.id);
  end
  $display("%s: false drop report for pass %0d", name, live.pass.id);
  $assertoff(0, tb_acc.u_dut.u_slots.a_skip_aborted);
  i_skip_valid = 1'b1;
  i_skip_seq   = live.pass.id[PASS_SEQ_W-1:0];
  @(negedge i_clk);
  i_skip_valid = 1'b0;
  $asserton(0, tb_acc.u_dut.u_slots.a_skip_aborted);
  drain_passes(name);
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Upset one copy of a voted register the first time it takes a new value during a job, then
// check that the copies agree again one cycle later and that the job ends exact, with no bad
// pass, mismatch pulse or error report
`define ACC_VOTE_UPSET_BITS(PATH, LO, W) \
  begin \
    int width; \
    int copy; \
    int bit_index; \
    logic [$bits(PATH.copy_r[0])-1:0] previous; \
    width = $bits(PATH.copy_r[0]); \
    previous = PATH.copy_r[0]; \
    while (PATH.copy_r[0] == previous && cycle - start < TIMEOUT) @(negedge i_clk); \
    copy = $urandom_range(0, 2); \
    bit_index = (LO) + $urandom_range(0, (W) - 1); \
    live = PATH.copy_r[0] != previous; \
    PATH.copy_r[copy][bit_index] = !PATH.copy_r[copy][bit_index]; \
    where = $sformatf("copy %0d bit %0d of %0d at cycle %0d", copy, bit_index, width, cycle); \
    @(negedge i_clk); \
    agree = PATH.copy_r[0] == PATH.copy_r[1] && PATH.copy_r[1] == PATH.copy_r[2]; \
  end

`define ACC_VOTE_UPSET(PATH) `ACC_VOTE_UPSET_BITS(PATH, 0, $bits(PATH.copy_r[0]))

typedef enum int {
  VOTE_SLOT_CTL,
  VOTE_PASS_0,
  VOTE_PASS_1,
  VOTE_PASS_2,
  VOTE_WALK,
  VOTE_PRELOAD,
  VOTE_PRELOAD_SUM,
  VOTE_LANE_STATUS,
  VOTE_FOLD,
  VOTE_LANE_SLOTS,
  VOTE_HALF_SLOTS,
  VOTE_OWNER,
  VOTE_VERIFY,
  VOTE_INT_ADD,
  VOTE_RSP_TRACK,
  VOTE_PRELOAD_PASS,
  VOTE_STASH_WRITE_PTR,
  VOTE_STASH_READ_PTR,
  VOTE_STASH_FILL,
  VOTE_FOLD_LAST,
  VOTE_PRE_HOLD,
  VOTE_OUT_HOLD,
  VOTE_CVT_1,
  VOTE_CVT_2,
  VOTE_CVT_3,
  VOTE_CVT_4,
  VOTE_FP_ADD_1,
  VOTE_FP_ADD_4
} vote_target_e;

task automatic run_vote_upset(vote_target_e target, fmt_in_e fmt);
  int    bad_before;
  int    bad_passes_before;
  int    pulses_before;
  int    errs_before;
  int    start;
  bit    live;
  bit    agree;
  string where;
  string name;
  ctx_t  ctx;
  name = $sformatf("upset in one copy of %s, %s", target.name(), fmt.name());
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  bad_passes_before = bad_passes;
  pulses_before = cksum_pulses;
  errs_before = err_log.size();
  ctx = ctx_t'($urandom_range(0, NUM_CTX - 1));
  live = 1'b0;
  agree = 1'b0;
  where = "";
  fork
    run_job(ctx, fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS, 3, K_STEP, FAULT_NONE, 0);
  join_none
  @(negedge i_clk);
  start = cycle;
  case (target)
    VOTE_SLOT_CTL: `ACC_VOTE_UPSET(u_dut.u_slots.u_ctl)
    VOTE_PASS_0: `ACC_VOTE_UPSET(u_dut.u_slots.g_pass[0].u_pass)
    VOTE_PASS_1: `ACC_VOTE_UPSET(u_dut.u_slots.g_pass[1].u_pass)
    VOTE_PASS_2: `ACC_VOTE_UPSET(u_dut.u_slots.g_pass[2].u_pass)
    VOTE_WALK: `ACC_VOTE_UPSET(u_dut.u_out.u_walk)
    VOTE_PRELOAD: `ACC_VOTE_UPSET(u_dut.u_pre)
    VOTE_PRELOAD_SUM: `ACC_VOTE_UPSET(u_dut.u_sum_ctl)
    VOTE_LANE_STATUS: `ACC_VOTE_UPSET(u_dut.u_lane_status)
    VOTE_FOLD: `ACC_VOTE_UPSET(u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.u_fold)
    VOTE_LANE_SLOTS: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.u_slot_ctl)
    VOTE_HALF_SLOTS: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[1].u_half.u_slot_ctl)
    VOTE_OWNER: `ACC_VOTE_UPSET(u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.u_owner)
    VOTE_VERIFY: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.u_verify)
    VOTE_INT_ADD:
    `ACC_VOTE_UPSET(u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[0].u_half.g_fold_stage[1].u_track)
    VOTE_PRELOAD_PASS: `ACC_VOTE_UPSET(u_dut.u_pre_pass)
    VOTE_RSP_TRACK: `ACC_VOTE_UPSET(u_dut.g_rsp_track[1].u_stage)
    VOTE_STASH_WRITE_PTR:
    `ACC_VOTE_UPSET_BITS(u_dut.g_lane[0].u_lane.g_half[0].u_half.u_stash.u_fifo.u_ctl,
                         STASH_COUNT_W + 2 + STASH_PTR_W, STASH_PTR_W)
    VOTE_STASH_READ_PTR:
    `ACC_VOTE_UPSET_BITS(u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.u_stash.u_fifo.u_ctl,
                         STASH_COUNT_W + 2, STASH_PTR_W)
    VOTE_STASH_FILL:
    `ACC_VOTE_UPSET_BITS(u_dut.g_lane[0].u_lane.g_half[1].u_half.u_stash.u_fifo.u_ctl, 0,
                         STASH_COUNT_W + 2)
    VOTE_FOLD_LAST:
    `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[0].u_half.g_fold_stage[FOLD_STAGES].u_track)
    VOTE_PRE_HOLD: `ACC_VOTE_UPSET(u_dut.u_pre_hold)
    VOTE_OUT_HOLD: `ACC_VOTE_UPSET(u_dut.u_out.u_hold)
`ifndef ABX_BUILD_EDGE
    VOTE_CVT_1: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[1].u_half.g_cvt.u_cvt.u_s1)
    VOTE_CVT_2: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[0].u_half.g_cvt.u_cvt.u_s2)
    VOTE_CVT_3: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[1].u_half.g_cvt.u_cvt.u_s3)
    VOTE_CVT_4: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[0].u_half.g_cvt.u_cvt.u_s4)
    VOTE_FP_ADD_1: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[1].u_half.g_fp_add.u_fp_add.u_s1)
    VOTE_FP_ADD_4: `ACC_VOTE_UPSET(u_dut.g_lane[0].u_lane.g_half[0].u_half.g_fp_add.u_fp_add.u_s4)
`endif
    default: begin
      where = "a target this build does not have";
    end
  endcase
  wait fork;
  drain_passes(name);
  repeat (4) @(posedge i_clk);
  $display("%s: %s", name, where);
  if (!live) begin
    outcome_bad++;
    $display("ERROR %s: the register took no new value during the job", name);
  end
  if (!agree) begin
    outcome_bad++;
    $display("ERROR %s: the copies still disagree one cycle after the upset", name);
  end
  if (bad_passes != bad_passes_before || cksum_pulses != pulses_before ||
      err_log.size() != errs_before) begin
    outcome_bad++;
    $display("ERROR %s: %0d bad passes, %0d mismatch pulses and %0d error reports, expected none",
             name, bad_passes - bad_passes_before, cksum_pulses - pulses_before,
             err_log.size() - errs_before);
  end
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Upset one copy of the slot of a waiting stash entry: the vote hides it and every pass
// ends exact, with no bad pass, mismatch pulse or error report
task automatic run_stash_slot_upset(fmt_in_e fmt);
  int    bad_before;
  int    bad_passes_before;
  int    pulses_before;
  int    errs_before;
  int    start;
  bit    live;
  string name;
  name = $sformatf("upset in one slot copy of a stash entry, %s", fmt.name());
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  bad_passes_before = bad_passes;
  pulses_before = cksum_pulses;
  errs_before = err_log.size();
  live = 1'b0;
  fork
    run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS,
            2, K_STEP, FAULT_NONE, 0);
  join_none
  @(negedge i_clk);
  start = cycle;
  while (!u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.stash_valid && cycle - start < TIMEOUT) begin
    @(negedge i_clk);
  end
  if (u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.stash_valid) begin
    int entry;
    int copy;
    int bit_index;
    entry = int'(u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.u_stash.u_fifo.ctl.read_ptr);
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, abx_acc_pkg::SLOT_W - 1);
    u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.u_stash.u_fifo.g_vote.vote_mem[entry][copy][bit_index] ^=
        1'b1;
    live = 1'b1;
    $display("%s: entry %0d copy %0d bit %0d at cycle %0d", name, entry, copy, bit_index, cycle);
  end
  wait fork;
  drain_passes(name);
  repeat (4) @(posedge i_clk);
  if (!live) begin
    outcome_bad++;
    $display("ERROR %s: the stash held no entry during the job", name);
  end
  if (bad_passes != bad_passes_before || cksum_pulses != pulses_before ||
      err_log.size() != errs_before) begin
    outcome_bad++;
    $display("ERROR %s: %0d bad passes, %0d mismatch pulses and %0d error reports, expected none",
             name, bad_passes - bad_passes_before, cksum_pulses - pulses_before,
             err_log.size() - errs_before);
  end
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Upset the head row register under a writeback request or stream beat that waits: the
// request holds its values, no handshake assertion fires, and every pass ends exact with
// no bad pass, mismatch pulse or error report
task automatic run_row_upset_waiting(fmt_in_e fmt, bit stream);
  int    bad_before;
  int    bad_passes_before;
  int    pulses_before;
  int    errs_before;
  int    start;
  bit    live;
  string name;
  name = $sformatf("head row upset under a waiting %s, %s", stream ? "stream beat" : "writeback",
                   fmt.name());
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  bad_passes_before = bad_passes;
  pulses_before = cksum_pulses;
  errs_before = err_log.size();
  sp_ready_pct = 50;
  out_ready_pct = 50;
  live = 1'b0;
  fork
    run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS,
            stream ? 1 : 2, K_STEP, FAULT_NONE, 0);
  join_none
  @(negedge i_clk);
  start = cycle;
  while (!(stream ? u_dut.u_out.walk.out_presented && u_dut.u_out.i_state == abx_acc_pkg::SL_STREAM :
           u_dut.u_out.walk.wb_presented) && cycle - start < TIMEOUT) begin
    @(negedge i_clk);
  end
  if (stream ? u_dut.u_out.walk.out_presented : u_dut.u_out.walk.wb_presented) begin
    int entry;
    int bit_index;
    if (stream) begin
      entry = int'(u_dut.u_out.walk.st_beat) * POST_LANES +
          $urandom_range(0, int'(u_dut.o_out.count) - 1);
    end else begin
      entry = int'(u_dut.u_out.walk.wb_line) * LINE_VALS + $urandom_range(0, LINE_VALS - 1);
    end
    bit_index = $urandom_range(0, abx_acc_pkg::ENTRY_W - 1);
    u_dut.u_out.row_r[entry][bit_index] ^= 1'b1;
    live = 1'b1;
    $display("%s: entry %0d bit %0d at cycle %0d", name, entry, bit_index, cycle);
  end
  wait fork;
  drain_passes(name);
  repeat (4) @(posedge i_clk);
  sp_ready_pct = 95;
  out_ready_pct = 80;
  if (!live) begin
    outcome_bad++;
    $display("ERROR %s: no request waited during the job", name);
  end
  if (bad_passes != bad_passes_before || cksum_pulses != pulses_before ||
      err_log.size() != errs_before) begin
    outcome_bad++;
    $display("ERROR %s: %0d bad passes, %0d mismatch pulses and %0d error reports, expected none",
             name, bad_passes - bad_passes_before, cksum_pulses - pulses_before,
             err_log.size() - errs_before);
  end
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Short passes back to back with every port ready: count the cycles in which a pass
// waits for a free slot, and the array's idle cycles between passes. The array model starts
// a pass 8 to 16 cycles after the accept, which stands in for the feeder's lead.
task automatic run_slot_rate(string name, fmt_in_e fmt, int k_steps, int k_last);
  int bad_before;
  int waits;
  int refusals;
  int passes;
  bit stop;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  sp_ready_pct = 100;
  out_ready_pct = 100;
  feed_ready_pct = 100;
  waits = 0;
  refusals = 0;
  passes = 0;
  stop = 1'b0;
  array_free = 0;
  array_busy = 0;
  array_idle = 0;
  fork
    begin
      run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS,
              k_steps, k_last, FAULT_NONE, 0);
      drain_passes(name);
      stop = 1'b1;
    end
    while (!stop) begin
      @(posedge i_clk);
      if (i_pass_valid && !o_pass_ready) begin
        if (u_dut.u_slots.ctl.state[u_dut.u_slots.ctl.next] != abx_acc_pkg::SL_FREE) begin
          waits++;
        end else begin
          refusals++;
        end
      end
      if (i_pass_valid && o_pass_ready && i_feed_ready) begin
        passes++;
      end
    end
  join
  $display(
      "%s: %0d passes, %0d cycles waiting for a free slot and %0d for a preload, array busy %0d and idle %0d cycles between passes (%0.1f %%)",
      name, passes, waits, refusals, array_busy, array_idle,
      100.0 * array_idle / (array_busy + array_idle));
  sp_ready_pct   = 95;
  out_ready_pct  = 80;
  feed_ready_pct = 80;
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// Full K-step passes of every tile back to back over three K steps, with every port ready
// and no gap between passes in the array. Checks that a slot's writeback and the next
// preload run in the same cycles, and that passes of 256 cycles or more never leave the
// array idle waiting for a slot.
task automatic run_full_rate(string name, fmt_in_e fmt);
  int bad_before;
  int both_before;
  int waits;
  int pass_cycles;
  bit stop;
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  both_before = both_ports;
  sp_ready_pct = 100;
  out_ready_pct = 100;
  feed_ready_pct = 100;
  gap_max = 0;
  waits = 0;
  stop = 1'b0;
  array_free = 0;
  array_busy = 0;
  array_idle = 0;
  pass_cycles = (fmt == FMT_INT8 || fmt == FMT_E4M3) ? K_STEP : K_STEP / 2;
  fork
    begin
      run_job(ctx_t'($urandom_range(0, NUM_CTX - 1)), fmt, TILES_M, TILES_N, ARRAY_ROWS, ARRAY_COLS,
              3, K_STEP, FAULT_NONE, 0);
      drain_passes(name);
      stop = 1'b1;
    end
    while (!stop) begin
      @(posedge i_clk);
      if (i_pass_valid && !o_pass_ready && u_dut.u_slots.ctl.state[u_dut.u_slots.ctl.next] != abx_acc_pkg::SL_FREE) begin
        waits++;
      end
    end
  join
  $display(
      "%s: passes of %0d cycles, %0d cycles offered while the next slot was busy, array busy %0d and idle %0d cycles between passes, %0d cycles with a writeback and a preload taken together",
      name, pass_cycles, waits, array_busy, array_idle, both_ports - both_before);
  if (both_ports == both_before) begin
    outcome_bad++;
    $display("ERROR %s: writeback and preload never ran in the same cycle", name);
  end
  if (pass_cycles >= 256 && array_idle != 0) begin
    outcome_bad++;
    $display("ERROR %s: the array waited %0d cycles for a slot", name, array_idle);
  end
  sp_ready_pct = 95;
  out_ready_pct = 80;
  feed_ready_pct = 80;
  gap_max = 3;
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

// A cell's drain left out next to the half boundary and at the last column
task automatic run_half_gaps(fmt_in_e fmt);
  int columns[3];
  columns = '{HALF_COLS - 1, HALF_COLS, ARRAY_COLS - 1};
  foreach (columns[i]) begin
    fault_col_pick = columns[i];
    run_fault($sformatf("drain left out at column %0d, %s", columns[i], fmt.name()), fmt,
              FAULT_GAP);
  end
  fault_col_pick = -1;
endtask

// Upset the pass number on the first drain of a block of one row to the number of a pass that
// is queued in another slot, ahead passes later. The passes start with every slot free, so
// each of the ahead passes behind holds a slot when the upset drain arrives. The upset pass
// must go bad and be retried once, and every other pass must end exact.
task automatic run_tag_queued(string name, fmt_in_e fmt, int ahead);
  int      bad_before;
  int      bad_passes_before;
  int      pulses_before;
  int      start;
  ctx_t    ctx;
  int      m0;
  int      n0;
  bit      last_k;
  pass_rec passes[$];
  bad_before = done_bad + outcome_bad + data_bad + beat_bad;
  bad_passes_before = bad_passes;
  pulses_before = cksum_pulses;
  ctx = ctx_t'($urandom_range(0, NUM_CTX - 1));
  m0 = $urandom_range(0, 100) * SUPER_M;
  n0 = $urandom_range(0, 100) * SUPER_N;
  feed_ready_pct = 100;

  // Let every slot go free
  repeat (64) @(posedge i_clk);

  // Queue the pass to upset and the passes behind it on the next tiles of one row band, as
  // a job's first K step or as a whole job of one K step that streams
  last_k = $urandom_range(0, 1) == 1;
  for (int i = 0; i <= ahead; i++) begin
    pass_rec p;
    p = make_pass(ctx, fmt, i, $urandom_range(1, ARRAY_ROWS), $urandom_range(1, ARRAY_COLS),
                  (i == 0) ? K_STEP : $urandom_range(1, K_STEP), 1'b1, last_k, m0, n0,
                  last_k && i == ahead, last_k && i == ahead);
    if (i == 0) begin
      p.fault = FAULT_TAG_QUEUED;
      p.tag_ahead = ahead;
      p.fault_row = $urandom_range(0, int'(p.pass.rows) - 1);
    end
    issue(p, 1'b0);
    if (p.expect_bad) begin
      fork
        retry_later(p);
      join_none
    end
    passes.push_back(p);
  end

  // Check that the pass named by the upset holds a slot when the drain arrives
  start = cycle;
  while (!passes[0].accepted && cycle - start < TIMEOUT) @(posedge i_clk);
  while (cycle < passes[0].tag_cycle && cycle - start < TIMEOUT) @(posedge i_clk);
  $display("%s: row %0d of pass %0d carries the number of pass %0d at cycle %0d", name,
           passes[0].fault_row, passes[0].pass.id, passes[ahead].pass.id, passes[0].tag_cycle);
  if (!passes[ahead].accepted || passes[ahead].done) begin
    outcome_bad++;
    $display("ERROR %s: pass %0d held no slot when the upset drain arrived", name,
             passes[ahead].pass.id);
  end

  drain_passes(name);
  repeat (4) @(posedge i_clk);
  feed_ready_pct = 80;
  if (bad_passes != bad_passes_before + 1 || cksum_pulses != pulses_before + 1) begin
    outcome_bad++;
    $display("ERROR %s: %0d bad passes and %0d mismatch pulses, expected one each", name,
             bad_passes - bad_passes_before, cksum_pulses - pulses_before);
  end
  report(name, done_bad + outcome_bad + data_bad + beat_bad - bad_before);
endtask

task automatic run_tests();
  fmt_in_e fp_fmts[2] = '{FMT_E4M3, FMT_MXFP4};

  run_format("int8 one K step", FMT_INT8, 12, 1, 1'b0);
  run_format("int8 several K steps", FMT_INT8, 10, 3, 1'b0);
  run_format("int8 short K steps", FMT_INT8, 10, 3, 1'b1);
  run_format("int4 several K steps", FMT_INT4, 6, 3, 1'b0);
  sp_ready_pct = 95;
  if (FP_ENABLE) begin
    run_format("e4m3 several K steps", FMT_E4M3, 8, 3, 1'b0);
    run_format("e4m3 short K steps", FMT_E4M3, 6, 3, 1'b1);
    run_format("mxfp4 several K steps", FMT_MXFP4, 8, 3, 1'b0);
    run_format("mxfp4 short K steps", FMT_MXFP4, 6, 3, 1'b1);
  end

  // FP partial sums preloaded while the scratchpad refuses most requests: a pass waits for its
  // preload and never goes bad
  if (FP_ENABLE) begin
    int bad_before;
    bad_before   = bad_passes;
    sp_ready_pct = 30;
    run_format("e4m3 several K steps, 70% refused", FMT_E4M3, 6, 3, 1'b0);
    run_format("mxfp4 several K steps, 70% refused", FMT_MXFP4, 6, 3, 1'b0);
    sp_ready_pct = 5;
    run_format("e4m3 several K steps, 95% refused", FMT_E4M3, 3, 3, 1'b1);
    run_format("mxfp4 several K steps, 95% refused", FMT_MXFP4, 3, 3, 1'b0);
    report("no FP pass goes bad under refusal", bad_passes - bad_before);
    sp_ready_pct = 95;
  end

  // Mixed formats back to back under heavy backpressure
  sp_ready_pct = 30;
  out_ready_pct = 25;
  feed_ready_pct = 50;
  chk_delay = 1;
  for (int j = 0; j < 10; j++) begin
    fmt_in_e fmt;
    fmt = FP_ENABLE ? fmt_in_e'($urandom_range(0, 3)) : fmt_in_e'($urandom_range(0, 1));
    random_job(fmt, 3, $urandom_range(0, 1) == 1);
  end
  drain_passes("mixed formats under backpressure");
  report("mixed formats under backpressure", done_bad + outcome_bad + data_bad + beat_bad);
  sp_ready_pct = 95;
  out_ready_pct = 80;
  feed_ready_pct = 80;
  chk_delay = 3;

  // Faults found before the writeback
  run_fault("drain value mismatch, integer", FMT_INT8, FAULT_DRAIN);
  run_fault("check value mismatch, integer", FMT_INT8, FAULT_CHECK);
  run_fault("array parity report, integer", FMT_INT4, FAULT_ARRAY);
  run_fault("tile-buffer parity in the fold, integer", FMT_INT8, FAULT_TILE_PARITY);
  run_fault("upset after the fold, integer", FMT_INT8, FAULT_FOLD);
  run_fault("drain left out, integer", FMT_INT8, FAULT_GAP);
  run_fault("drain left out, integer", FMT_INT4, FAULT_GAP);
  run_fault("check value left out, integer", FMT_INT8, FAULT_NO_CHECK);
  run_fault("pass number upset on a block's first drain, integer", FMT_INT8, FAULT_TAG);
  run_fault("pass number upset on the only pass's first drain", FMT_INT8, FAULT_TAG, 1'b1);
  run_fault("pass number upset on the only pass's first drain", FMT_INT4, FAULT_TAG, 1'b1);
  if (FP_ENABLE) begin
    run_fault("drain left out, FP", fp_fmts[$urandom_range(0, 1)], FAULT_GAP);
    run_fault("check value left out, FP", fp_fmts[$urandom_range(0, 1)], FAULT_NO_CHECK);
    run_fault("drain value mismatch, FP", fp_fmts[$urandom_range(0, 1)], FAULT_DRAIN);
    run_fault("check value mismatch, FP", fp_fmts[$urandom_range(0, 1)], FAULT_CHECK);
    run_fault("array parity report, FP", fp_fmts[$urandom_range(0, 1)], FAULT_ARRAY);
    run_fault("tile-buffer parity in the fold, FP", fp_fmts[$urandom_range(0, 1)],
              FAULT_TILE_PARITY);
  end

  // Upsets in the stash entries and the preload counters are charged to their pass
  run_fault("stash column upset, integer", FMT_INT8, FAULT_STASH_COL);
  run_fault("stash value upset, integer", FMT_INT4, FAULT_STASH_VALUE);
  run_fault("preload row counter upset", FMT_INT8, FAULT_PRE_ROW);
  sp_ready_pct = 50;
  run_fault("preload row counter upset under a waiting read", FMT_INT8, FAULT_PRE_ROW_HELD);
  sp_ready_pct = 95;
  run_fault("preload row counter shadow upset", FMT_INT4, FAULT_PRE_SHADOW);
  run_fault("outstanding preload count upset", FMT_INT8, FAULT_PRE_OUT);
  if (FP_ENABLE) begin
    run_fault("stash column upset, FP", fp_fmts[$urandom_range(0, 1)], FAULT_STASH_COL);
    run_fault("stash value upset, FP", fp_fmts[$urandom_range(0, 1)], FAULT_STASH_VALUE);
  end
  chk_delay = 2;

  // Faults that fail the job
  run_error("parity at writeback", FMT_INT8, FAULT_WRITEBACK, 2, 0, ST_CHECKSUM, 8'd2);
  run_error("parity while streaming", FMT_INT8, FAULT_WRITEBACK, 1, 0, ST_CHECKSUM, 8'd2);
  run_error("poisoned partial sums", FMT_INT8, FAULT_POISON, 2, 1, ST_POISON, 8'd0);
  if (FP_ENABLE) begin
    run_error("poisoned partial sums, FP", FMT_MXFP4, FAULT_POISON, 3, 2, ST_POISON, 8'd0);
  end

  // Aborts
  run_abort("abort in the middle of an integer job", FMT_INT8);
  if (FP_ENABLE) begin
    run_abort("abort in the middle of an FP job", FMT_E4M3);
  end
  run_skip("dropped pass, then clean passes, integer", FMT_INT8);
  if (FP_ENABLE) begin
    run_skip("dropped pass, then clean passes, FP", FMT_MXFP4);
  end

  run_false_skip("drop report for a live pass, integer", FMT_INT8);
  if (FP_ENABLE) begin
    run_false_skip("drop report for a live pass, FP", FMT_E4M3);
  end

  // Upsets in voted registers are outvoted and leave every pass exact
  for (int t = VOTE_SLOT_CTL; t <= VOTE_OUT_HOLD; t++) begin
    run_vote_upset(vote_target_e'(t), (t % 2 == 0) ? FMT_INT8 : FMT_INT4);
  end
  run_stash_slot_upset(FMT_INT8);
  if (FP_ENABLE) begin
    run_stash_slot_upset(FMT_MXFP4);
  end

  // Upsets of the head row under a waiting request leave the request as it was
  run_row_upset_waiting(FMT_INT8, 1'b0);
  run_row_upset_waiting(FMT_INT4, 1'b1);
  if (FP_ENABLE) begin
    run_row_upset_waiting(FMT_MXFP4, 1'b0);
  end
  if (FP_ENABLE) begin
    for (int t = VOTE_CVT_1; t <= VOTE_CVT_4; t++) begin
      run_vote_upset(vote_target_e'(t), FMT_INT8);
    end
    run_vote_upset(VOTE_FP_ADD_1, FMT_E4M3);
    run_vote_upset(VOTE_FP_ADD_4, FMT_MXFP4);
  end

  // Missing drains at the half boundary
  run_half_gaps(FMT_INT8);
  if (FP_ENABLE) begin
    run_half_gaps(FMT_MXFP4);
  end

  // Full-rate passes: 16-cycle MXFP4 blocks, writeback and preload together
  run_full_rate("int4 full K-step passes back to back", FMT_INT4);
  if (FP_ENABLE) begin
    run_full_rate("mxfp4 full K-step passes back to back", FMT_MXFP4);
  end

  // Slot use of short integer passes, K 128 or the K step if shorter
  begin
    int k_short;
    k_short = (K_STEP < 128) ? K_STEP : 128;
    run_slot_rate($sformatf("int4 passes of K %0d, one K step", k_short), FMT_INT4, 1, k_short);
    run_slot_rate($sformatf("int4 passes of K %0d after a K step", k_short), FMT_INT4, 2, k_short);
    run_slot_rate($sformatf("int8 passes of K %0d after a K step", k_short), FMT_INT8, 2, k_short);
  end

  // Pass number upsets that name a pass queued in another slot
  run_tag_queued("pass number upset to the next queued pass, integer", FMT_INT8, 1);
  run_tag_queued("pass number upset to the pass two ahead, integer", FMT_INT4, 2);
  if (FP_ENABLE) begin
    run_tag_queued("pass number upset to the next queued pass, FP", FMT_E4M3, 1);
    run_tag_queued("pass number upset to the pass two ahead, FP", FMT_MXFP4, 2);
  end

  report("scratchpad accesses stay in the partial-sum region", stray_sp);
  report("one mismatch pulse per bad pass", (cksum_pulses == bad_passes) ? 0 : 1);
  report("every context idle at the end", (o_ctx_idle == '1) ? 0 : 1);
endtask
