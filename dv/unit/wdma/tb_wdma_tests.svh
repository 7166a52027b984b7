// Write engine tests

// Queue the row blocks of several jobs, interleaved at random
task automatic queue_jobs(input int ctxs[$]);
  rb_item_t lists[NUM_CTX][$];
  int left;
  foreach (ctxs[i]) begin
    int queued_before;
    queued_before = rb_queue.size();
    queue_job_blocks(ctxs[i]);
    while (rb_queue.size() > queued_before) lists[ctxs[i]].push_front(rb_queue.pop_back());
  end
  left = 0;
  foreach (ctxs[i]) left += lists[ctxs[i]].size();
  while (left != 0) begin
    int pick;
    pick = ctxs[$urandom_range(ctxs.size()-1)];
    if (lists[pick].size() != 0) begin
      rb_queue.push_back(lists[pick].pop_front());
      left--;
    end
  end
endtask

// Wait for free contexts queued_before reusing them
task automatic wait_jobs_done(input int limit);
  drain(limit);
endtask

// Row starts at every byte offset against every row length up to two lines
task automatic test_strobes();
  int start_errors;
  int ctxs[$];
  int elem_list[2];
  start_errors = errors + u_mem.errors;
  begin_test("strobes_every_offset_and_length");
  set_mem(85, 85, 90, 1, 80);
  sp_ready_pct = 85;
  elem_list = '{1, 4};
  foreach (elem_list[e]) begin
    int max_cols;
    max_cols = (2 * LB + 1) / elem_list[e];
    for (int cols = 1; cols <= max_cols; cols += NUM_CTX) begin
      ctxs.delete();
      for (int c = 0; c < NUM_CTX && cols + c <= max_cols; c++) begin
        int n;
        n = cols + c;
        // One byte more than whole lines per row walks the start offset
        make_job(c, c % NQ, LB, n, elem_list[e] == 1 ? OUT_INT8 : OUT_INT32,
                 longint'(((n * elem_list[e] + LB - 1) / LB + 1) * LB / elem_list[e] + 1),
                 $urandom_range(1, 3), rand_base());
        ctxs.push_back(c);
      end
      queue_jobs(ctxs);
      drain(200000);
      check_memory();
      check_quiet();
      clear_state();
    end
  end
  end_test("strobes_every_offset_and_length", start_errors);
endtask

// Rows that straddle 4 KiB boundaries
task automatic test_page_split();
  int start_errors;
  int ctxs[$];
  start_errors = errors + u_mem.errors;
  begin_test("page_split");
  set_mem(90, 90, 90, 1, 60);
  sp_ready_pct = 90;
  for (int round = 0; round < 4; round++) begin
    ctxs.delete();
    for (int c = 0; c < 4; c++) begin
      fmt_out_e fmt;
      int elem;
      fmt  = (c % 2 == 0) ? OUT_FP32 : OUT_E4M3;
      elem = c % 2 == 0 ? 4 : 1;
      make_job(c, c % NQ, 2 * ARRAY_ROWS, SUPER_N, fmt, longint'((4096 + $urandom_range(1, 3 * LB
               )) / elem), 1, (rand_base() & ~64'hFFF) + 64'h1000 - longint'($urandom_range(
               1, 2 * LB)));
      ctxs.push_back(c);
    end
    queue_jobs(ctxs);
    drain(200000);
    check_memory();
    check_quiet();
    clear_state();
  end
  end_test("page_split", start_errors);
endtask

// D spread over one to eight descriptors, several jobs at once
task automatic test_descriptors();
  int start_errors;
  int ctxs[$];
  start_errors = errors + u_mem.errors;
  begin_test("d_over_descriptors");
  set_mem(80, 80, 85, 1, 300);
  sp_ready_pct = 80;
  for (int round = 0; round < 4; round++) begin
    ctxs.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      int rows;
      int cols;
      fmt_out_e fmt;
      rows = $urandom_range(ARRAY_ROWS + 1, 3 * ARRAY_ROWS + 5);
      cols = $urandom_range(1, SUPER_N + SUPER_N / 2);
      fmt  = fmt_out_e'($urandom_range(3));
      make_job(c, $urandom_range(NQ - 1), rows, cols, fmt, longint'(cols + $urandom_range(0, 70)),
               1 + (c + round) % MAX_DBUFS, rand_base());
      ctxs.push_back(c);
    end
    queue_jobs(ctxs);
    drain(400000);
    check_memory();
    check_quiet();
    clear_state();
  end
  end_test("d_over_descriptors", start_errors);
endtask

// Rows that follow each other in memory (pitch equal to the row length), which
// share bursts up to the page end: every width from one byte to a full row
// block, row starts anywhere in a line, D over one to eight descriptors and
// regions that cross 4 KiB boundaries
task automatic test_contiguous_rows();
  int start_errors;
  int ctxs[$];
  int total_rows;
  int d_bursts;
  start_errors = errors + u_mem.errors;
  begin_test("contiguous_rows");
  total_rows = 0;
  d_bursts   = 0;
  for (int round = 0; round < 6; round++) begin
    int aw_before;
    aw_before = u_mem.aw_log_id.size();
    set_mem(85, 85, 85, 1, 150);
    sp_ready_pct = 85;
    ctxs.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      fmt_out_e fmt;
      int elem;
      int cols;
      int rows;
      longint unsigned base;
      fmt  = fmt_out_e'($urandom_range(3));
      elem = int'(out_bytes(fmt));
      case ($urandom_range(
          3
      ))
        0: cols = $urandom_range(1, 4);
        1: cols = (LB / elem) * $urandom_range(1, SUPER_N * elem / LB);
        2: cols = SUPER_N;
        default: cols = $urandom_range(1, SUPER_N);
      endcase
      rows = $urandom_range(1, 3 * ARRAY_ROWS + 3);
      // Start some regions just below a page end
      base = rand_base();
      if ($urandom_range(1) == 0) base = (base | 64'hFFF) - longint'($urandom_range(4 * LB));
      make_job(c, $urandom_range(NQ - 1), rows, cols, fmt, longint'(cols), $urandom_range(
               1, rows < MAX_DBUFS ? rows : MAX_DBUFS), base);
      ctxs.push_back(c);
      total_rows += rows;
    end
    queue_jobs(ctxs);
    drain(400000);
    for (int i = aw_before; i < u_mem.aw_log_id.size(); i++) begin
      if (u_mem.aw_log_id[i] >= NQ) d_bursts++;
    end
    check_memory();
    check_quiet();
    clear_state();
  end
  // Rows that follow each other must share bursts
  $display("  %0d contiguous rows stored in %0d D bursts", total_rows, d_bursts);
  if (d_bursts * 2 > total_rows) begin
    fail($sformatf("%0d D bursts for %0d contiguous rows", d_bursts, total_rows));
  end
  end_test("contiguous_rows", start_errors);
endtask

// Completions keep flowing while a store waits for the scratchpad and its
// bursts wait for B responses
task automatic test_cw_not_blocked();
  int start_errors;
  int ctxs[$];
  int done_before;
  start_errors = errors + u_mem.errors;
  begin_test("completions_beside_stalled_store");
  set_mem(90, 90, 100, 1, 40);
  sp_ready_pct = 100;
  ctxs.delete();
  for (int c = 0; c < 2; c++) begin
    make_job(c, c, 4 * ARRAY_ROWS, 2 * SUPER_N, OUT_FP32, 64'(2 * SUPER_N + 3), 2, rand_base());
    ctxs.push_back(c);
  end
  // Hold every D response until the store stops at its credit cap, then
  // stall the staging reads as well
  for (int q = 0; q < NQ; q++) u_mem.hold_id[NQ+q] = 1'b1;
  queue_jobs(ctxs);
  repeat (1500) @(posedge clk);
  if (u_mem.d_total() < QUEUE_CAP) begin
    fail($sformatf("%0d D writes held, expected at least %0d", u_mem.d_total(), QUEUE_CAP));
  end
  sp_ready_pct = 0;
  repeat (200) @(posedge clk);
  cw_max_wait = 0;
  done_before = cw_done;
  for (int i = 0; i < 40; i++) begin
    submit_cw($urandom_range(NQ - 1), rand_base() + longint'($urandom_range(4095)), $urandom_range(
              1, 64));
    repeat ($urandom_range(40)) @(posedge clk);
  end
  repeat (400) @(posedge clk);
  if (cw_done - done_before != 40) begin
    fail($sformatf("%0d of 40 completions answered beside the stalled store", cw_done - done_before
         ));
  end
  $display(
      "  completions beside a stalled store: longest wait %0d cycles, D writes outstanding %0d",
      cw_max_wait, u_mem.d_total());
  if (u_mem.d_total() > D_LIMIT) fail("D writes above their share");
  sp_ready_pct = 90;
  for (int q = 0; q < NQ; q++) u_mem.hold_id[NQ+q] = 1'b0;
  drain(400000);
  check_memory();
  check_quiet();
  clear_state();
  end_test("completions_beside_stalled_store", start_errors);
endtask

// The D writes of an aborted job wait for their responses while another
// queue's job stores
task automatic test_dead_writes();
  int start_errors;
  int ctxs[$];
  start_errors = errors + u_mem.errors;
  begin_test("dead_writes_do_not_block");
  set_mem(100, 100, 100, 1, 40);
  sp_ready_pct = 100;
  u_mem.hold_id[NQ+0] = 1'b1;
  make_job(0, 0, 4 * ARRAY_ROWS, SUPER_N, OUT_FP32, 64'(SUPER_N + 3), 1, rand_base());
  ctxs = '{0};
  queue_jobs(ctxs);
  repeat (1500) @(posedge clk);
  if (u_mem.id_outstanding[NQ+0] != QUEUE_CAP) begin
    fail($sformatf("queue 0 holds %0d D writes, cap is %0d", u_mem.id_outstanding[NQ+0], QUEUE_CAP
         ));
  end
  @(negedge clk);
  ctx_abort[0] <= 1'b1;
  jobs[0].aborted = 1'b1;
  jobs[0].abort_cycle = cycle;
  make_job(1, 1, 2 * ARRAY_ROWS, SUPER_N, OUT_FP32, 64'(SUPER_N + 1), 2, rand_base());
  ctxs = '{1};
  queue_jobs(ctxs);
  while (!jobs[1].stored && cycle < jobs[0].abort_cycle + 20000) @(posedge clk);
  if (!jobs[1].stored) fail("job on queue 1 blocked by the dead writes of queue 0");
  if (ctx_idle[0]) fail("aborted context idle with writes unanswered");
  if (!q_busy[0]) fail("queue 0 not busy with writes unanswered");
  u_mem.hold_id[NQ+0] = 1'b0;
  while (!ctx_idle[0]) @(posedge clk);
  @(negedge clk);
  ctx_abort[0] <= 1'b0;
  drain(100000);
  check_memory();
  check_quiet();
  clear_state();
  end_test("dead_writes_do_not_block", start_errors);
endtask

// Many jobs on several queues, B responses reordered
task automatic test_job_tracking();
  int start_errors;
  int ctxs[$];
  start_errors = errors + u_mem.errors;
  begin_test("per_job_b_tracking");
  set_mem(85, 85, 80, 1, 400);
  sp_ready_pct = 85;
  for (int round = 0; round < 3; round++) begin
    ctxs.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      make_job(c, c % NQ, $urandom_range(1, 2 * ARRAY_ROWS), $urandom_range(1, 2 * SUPER_N),
               fmt_out_e'($urandom_range(3)), 64'($urandom_range(2 * SUPER_N, 3 * SUPER_N)),
               $urandom_range(1, 4), rand_base());
      ctxs.push_back(c);
    end
    queue_jobs(ctxs);
    fork
      begin
        for (int i = 0; i < 30; i++) begin
          submit_cw($urandom_range(NQ - 1), rand_base() + longint'($urandom_range(4095)),
                    $urandom_range(1, 64));
          repeat ($urandom_range(60)) @(posedge clk);
        end
      end
    join
    drain(400000);
    check_memory();
    check_quiet();
    clear_state();
  end
  if (u_mem.max_d_total > D_LIMIT) fail($sformatf("%0d D writes outstanding", u_mem.max_d_total));
  for (int q = 0; q < NQ; q++) begin
    if (u_mem.max_q_d[q] > QUEUE_CAP)
      fail($sformatf("queue %0d had %0d D writes", q, u_mem.max_q_d[q]));
  end
  end_test("per_job_b_tracking", start_errors);
endtask

// Abort a job in the middle of its store, also while its rows share bursts
task automatic test_abort(input bit contiguous = 1'b0);
  int start_errors;
  int ctxs[$];
  string name;
  name = contiguous ? "abort_mid_joined_store" : "abort_mid_store";
  start_errors = errors + u_mem.errors;
  begin_test(name);
  for (int round = 0; round < 5; round++) begin
    int victim;
    int late;
    set_mem(80, 70, 90, 20, 200);
    sp_ready_pct = 85;
    ctxs.delete();
    for (int c = 0; c < 3; c++) begin
      if (contiguous) begin
        int cols;
        cols = c == 2 ? SUPER_N - 3 : SUPER_N;
        make_job(c, c, 3 * ARRAY_ROWS, cols, c == 1 ? OUT_INT8 : OUT_INT32, 64'(cols), 2,
                 rand_base());
      end else begin
        make_job(c, c, 3 * ARRAY_ROWS, SUPER_N + 9, c == 1 ? OUT_INT8 : OUT_INT32,
                 64'(SUPER_N + 40), 2, rand_base());
      end
      ctxs.push_back(c);
    end
    queue_jobs(ctxs);
    victim = round % 3;
    repeat ($urandom_range(100, 1500)) @(posedge clk);
    @(negedge clk);
    ctx_abort[victim] <= 1'b1;
    jobs[victim].aborted = 1'b1;
    jobs[victim].abort_cycle = cycle;
    // Released once nothing of the job is left, as the RAS unit does
    while (!ctx_idle[victim] || (rb_valid && int'(rb.ctx) == victim)) @(posedge clk);
    repeat (2) @(posedge clk);
    if (u_mem.outstanding != 0) begin
      foreach (u_mem.b_wait[id]) begin
        foreach (u_mem.b_wait[id][k]) begin
          if (expect_ctx.exists(
                  u_mem.b_wait[id][k].addr + longint'(LB - 1)
              ) && expect_ctx[u_mem.b_wait[id][k].addr+longint'(LB-1)] == victim) begin
            fail("aborted context idle with a write unanswered");
          end
        end
      end
    end
    @(negedge clk);
    ctx_abort[victim] <= 1'b0;
    drain(400000);
    // Beats already past the W sender may still carry strobes
    late = 0;
    for (int i = 0; i < u_mem.beat_log_addr.size(); i++) begin
      if (u_mem.beat_log_cycle[i] > jobs[victim].abort_cycle + 2) begin
        for (int b = 0; b < LB; b++) begin
          longint unsigned a;
          a = u_mem.beat_log_addr[i] + longint'(b);
          if (expect_ctx.exists(a) && expect_ctx[a] == victim) begin
            late++;
            break;
          end
        end
      end
    end
    if (late > 6) fail($sformatf("%0d strobed beats of the aborted job after the abort", late));
    check_memory();
    check_quiet();
    clear_state();
    u_mem.beat_log_addr.delete();
    u_mem.beat_log_cycle.delete();
  end
  end_test(name, start_errors);
endtask

// Abort a job in the cycle in which its row's last line is read and the row
// after it, now dead, is skipped. The row still needs its flush beat, or every
// later burst takes the wrong beats.
task automatic test_abort_beside_flush();
  int start_errors;
  int ctxs[$];
  bit hit;
  start_errors = errors + u_mem.errors;
  begin_test("abort_beside_flush_beat");
  set_mem(90, 90, 90, 1, 60);
  sp_ready_pct = 80;
  ctxs.delete();
  // A pitch one element over the row length moves each row's start in its line
  make_job(0, 0, 3 * ARRAY_ROWS, SUPER_N, OUT_INT32, 64'(SUPER_N + 1), 1, rand_base());
  make_job(1, 1, 3 * ARRAY_ROWS, SUPER_N, OUT_INT32, 64'(SUPER_N + 1), 2, rand_base());
  ctxs = '{0, 1};
  queue_jobs(ctxs);
  hit = 1'b0;
  while (!hit && cycle < 64'd2_900_000) begin
    @(negedge clk);
    if (u_dut.u_read.sp_accept && u_dut.u_read.issue_r.extra && int'(u_dut.u_read.issue_r.ctx) == 0
        && u_dut.u_read.line_r == u_dut.u_read.issue_r.lines - 1'b1 && u_dut.u_read.i_row_valid
        && int'(u_dut.u_read.i_row.ctx) == 0 && !u_dut.u_read.i_row.end_only
        && !u_dut.u_read.i_row.rb_last && !u_dut.u_read.second_r) begin
      ctx_abort[0] <= 1'b1;
      jobs[0].aborted = 1'b1;
      jobs[0].abort_cycle = cycle;
      hit = 1'b1;
    end
  end
  if (!hit) fail("no cycle found with a last line read beside a row to skip");
  while (!ctx_idle[0] || (rb_valid && int'(rb.ctx) == 0)) @(posedge clk);
  repeat (2) @(posedge clk);
  @(negedge clk);
  ctx_abort[0] <= 1'b0;
  drain(400000);
  check_memory();
  check_quiet();
  clear_state();
  end_test("abort_beside_flush_beat", start_errors);
endtask

// SLVERR and DECERR on D and completion writes, also on bursts of joined rows
task automatic test_write_errors(input bit contiguous = 1'b0);
  int start_errors;
  int ctxs[$];
  longint unsigned want_addr[$];
  int want_ctx[$];
  string name;
  name = contiguous ? "write_errors_joined_rows" : "write_errors";
  start_errors = errors + u_mem.errors;
  begin_test(name);
  set_mem(90, 90, 90, 1, 100);
  sp_ready_pct = 90;
  u_mem.err_enable = 1'b1;
  u_mem.aw_log_addr.delete();
  u_mem.aw_log_id.delete();
  ctxs.delete();
  for (int c = 0; c < NUM_CTX; c++) begin
    if (contiguous) begin
      int cols;
      cols = $urandom_range(SUPER_N / 2, SUPER_N);
      make_job(c, c % NQ, 2 * ARRAY_ROWS, cols, c % 2 == 0 ? OUT_FP32 : OUT_INT8, 64'(cols),
               $urandom_range(1, 3), rand_base());
    end else begin
      make_job(c, c % NQ, 2 * ARRAY_ROWS, SUPER_N, OUT_FP32, 64'($urandom_range(1000, 1100)),
               $urandom_range(1, 3), rand_base());
    end
    ctxs.push_back(c);
  end
  queue_jobs(ctxs);
  for (int i = 0; i < 60; i++) begin
    submit_cw($urandom_range(NQ - 1), rand_base() + longint'($urandom_range(4095)), $urandom_range(
              1, 64));
  end
  drain(400000);
  for (int i = 0; i < u_mem.aw_log_addr.size(); i++) begin
    if (u_mem.aw_log_id[i] >= NQ && page_resp(u_mem.aw_log_addr[i], 1'b1) != 2'b00) begin
      int c;
      c = -1;
      for (int b = 0; b < LB; b++) begin
        if (expect_ctx.exists(u_mem.aw_log_addr[i] + longint'(b))) begin
          c = expect_ctx[u_mem.aw_log_addr[i]+longint'(b)];
          break;
        end
      end
      want_addr.push_back(u_mem.aw_log_addr[i]);
      want_ctx.push_back(c);
    end
  end
  if (want_addr.size() == 0) fail("no D burst met an error page");
  if (err_addr_seen.size() != want_addr.size()) begin
    fail($sformatf("%0d write errors reported, %0d expected", err_addr_seen.size(), want_addr.size()
         ));
  end
  foreach (want_addr[i]) begin
    int hit;
    hit = -1;
    foreach (err_addr_seen[j]) begin
      if (err_addr_seen[j] == want_addr[i] && err_ctx_seen[j] == want_ctx[i]) begin
        hit = j;
        break;
      end
    end
    if (hit < 0) fail($sformatf("no error for burst %h of context %0d", want_addr[i], want_ctx[i]));
    else begin
      err_addr_seen.delete(hit);
      err_ctx_seen.delete(hit);
    end
  end
  $display("  %0d D bursts with errors reported", want_addr.size());
  check_memory();
  check_quiet();
  u_mem.err_enable = 1'b0;
  clear_state();
  end_test(name, start_errors);
endtask

// A poisoned staging line is reported and its bytes are not written
task automatic test_poison();
  int start_errors;
  int ctxs[$];
  int hits;
  start_errors = errors + u_mem.errors;
  begin_test("poisoned_staging_line");
  set_mem(90, 90, 90, 1, 60);
  sp_ready_pct = 90;
  for (int round = 0; round < 3; round++) begin
    int victim;
    int row;
    int line;
    int slot;
    ctxs.delete();
    for (int c = 0; c < 2; c++) begin
      make_job(c, c, ARRAY_ROWS, SUPER_N, OUT_INT32, 64'(SUPER_N + 5), 1, rand_base());
      ctxs.push_back(c);
    end
    victim = round % 2;
    // Hold the victim's only row block until a line of it is poisoned
    queue_job_blocks(1 - victim);
    queue_job_blocks(victim);
    while (!(rb_valid && int'(rb.ctx) == victim)) @(posedge clk);
    slot = int'(rb.slot);
    row = $urandom_range(int'(rb.rows) - 1);
    line = $urandom_range(STAGE_ROW_LINES - 1);
    poison_line[stage_line(slot, row, line)] = 1'b1;
    // Its bytes must stay unwritten
    for (int i = 0; i < LB; i++) begin
      longint unsigned a;
      a = d_addr(victim, row, 0) + longint'(line * LB + i);
      if (expect_mem.exists(a)) begin
        expect_mem[a] = u_mem.read_byte(a);
        allowed.delete(a);
      end
    end
    drain(200000);
    hits = 0;
    foreach (poison_seen[i]) if (poison_seen[i] == victim) hits++;
    if (hits != 1 || poison_seen.size() != 1) begin
      fail($sformatf("%0d poison reports, %0d for context %0d", poison_seen.size(), hits, victim));
    end
    check_memory();
    check_quiet();
    clear_state();
    // A new job on the same context reports its own poison again
    ctx_abort[victim] <= 1'b1;
    @(posedge clk);
    ctx_abort[victim] <= 1'b0;
    @(posedge clk);
  end
  end_test("poisoned_staging_line", start_errors);
endtask

// B responses with nothing outstanding on their ID
task automatic test_stray();
  int start_errors;
  int strays_before;
  start_errors  = errors + u_mem.errors;
  strays_before = stray_count;
  begin_test("stray_responses");
  set_mem(100, 100, 100, 5, 20);
  u_mem.inject_stray(0);
  u_mem.inject_stray(NQ + 1);
  u_mem.inject_stray(NUM_ID - 1);
  repeat (50) @(posedge clk);
  if (stray_count - strays_before != 3) begin
    fail($sformatf("%0d stray pulses for 3 stray responses", stray_count - strays_before));
  end
  end_test("stray_responses", start_errors);
endtask

// Block reset with stores and completions in flight
task automatic test_reset();
  int start_errors;
  int ctxs[$];
  bit active;
  start_errors = errors + u_mem.errors;
  begin_test("reset_mid_traffic");
  set_mem(90, 90, 90, 10, 100);
  sp_ready_pct = 90;
  ctxs.delete();
  for (int c = 0; c < 2; c++) begin
    make_job(c, c, 2 * ARRAY_ROWS, SUPER_N, OUT_INT32, 64'(SUPER_N + 1), 1, rand_base());
    ctxs.push_back(c);
  end
  queue_jobs(ctxs);
  for (int i = 0; i < 10; i++) submit_cw(i % NQ, rand_base(), 40);
  repeat (400) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  active = 1'b0;
  repeat (6) begin
    @(posedge clk);
    if (rb_ready || cw_ready || bready || awvalid || wvalid || sp_valid || cwr_valid
        || stored_valid || err_valid || slot_free_valid) begin
      active = 1'b1;
    end
  end
  if (active) fail("a port was active during reset");
  rb_queue.delete();
  cw_queue.delete();
  for (int t = 0; t < NUM_CW_TAGS; t++) cw_out[t].busy = 1'b0;
  clear_state();
  // New work offered in the first cycle after reset
  ctxs.delete();
  make_job(3, 1, ARRAY_ROWS, 40, OUT_INT8, 64'd77, 1, rand_base());
  ctxs.push_back(3);
  queue_jobs(ctxs);
  submit_cw(2, rand_base() + 64'd13, 33);
  @(negedge clk);
  rst_n = 1'b1;
  drain(100000);
  check_memory();
  check_quiet();
  clear_state();
  end_test("reset_mid_traffic", start_errors);
endtask

// Store rate with long B latency and 10 % backpressure
task automatic measure_store(input string name, input fmt_out_e fmt, output real rate);
  int ctxs[$];
  longint start_cycle;
  longint start_beats;
  set_mem(90, 90, 100, 250, 250);
  sp_ready_pct = 90;
  ctxs.delete();
  for (int c = 0; c < 2; c++) begin
    make_job(c, c, 2 * ARRAY_ROWS, SUPER_N, fmt, 64'(SUPER_N), 1, rand_base() & ~64'hFFF);
    ctxs.push_back(c);
  end
  queue_jobs(ctxs);
  start_cycle = cycle;
  start_beats = u_mem.beats_written;
  drain(400000);
  rate = real'(u_mem.beats_written - start_beats) / real'(cycle - start_cycle);
  $display("  store %-24s %0.3f beats/cycle (%0d beats in %0d cycles)", name, rate,
           u_mem.beats_written - start_beats, cycle - start_cycle);
  check_memory();
  check_quiet();
  clear_state();
endtask

task automatic test_throughput();
  int  start_errors;
  real fp32_rate;
  real int8_rate;
  start_errors = errors + u_mem.errors;
  begin_test("store_throughput");
  measure_store("FP32 rows", OUT_FP32, fp32_rate);
  measure_store("INT8 rows", OUT_INT8, int8_rate);
  end_test("store_throughput", start_errors, $sformatf(
           " (FP32 rows %0.3f, INT8 rows %0.3f beats/cycle)", fp32_rate, int8_rate));
endtask

task automatic run_tests();
  test_strobes();
  test_page_split();
  test_descriptors();
  test_contiguous_rows();
  test_job_tracking();
  test_cw_not_blocked();
  test_dead_writes();
  test_abort();
  test_abort(1'b1);
  test_abort_beside_flush();
  test_write_errors();
  test_write_errors(1'b1);
  test_poison();
  test_stray();
  test_reset();
  test_throughput();
endtask
