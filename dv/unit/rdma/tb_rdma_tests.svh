// Read engine tests

// Ring blocks on every queue, with error pages
task automatic test_ring();
  int start_errors;
  int responses_before;
  start_errors = errors;
  responses_before = ring_responses;
  begin_test("ring_reads");
  set_mem(80, 90, 1, 80);
  sp_ready_pct = 80;
  u_mem.err_enable = 1'b1;
  for (int i = 0; i < 300; i++) begin
    submit_ring($urandom_range(NQ - 1), rand_addr() & ~64'h3F);
  end
  drain(40000);
  settle(2000);
  u_mem.err_enable = 1'b0;
  if (ring_responses - responses_before != 300) begin
    fail($sformatf("%0d ring responses for 300 reads", ring_responses - responses_before));
  end
  check_quiet();
  end_test("ring_reads", start_errors);
endtask

// Every start offset against every length up to three lines
task automatic test_realign();
  int start_errors;
  int id;
  start_errors = errors;
  begin_test("realign_every_offset_and_length");
  set_mem(85, 85, 1, 120);
  sp_ready_pct = 85;
  ld_gap_pct   = 10;
  for (int len = 1; len <= 3 * LB + 1; len++) begin
    int q;
    q = len % NQ;
    // Rows step one byte further each, so LB rows visit every offset
    submit_load(q, q, rand_addr() + longint'($urandom_range(LB - 1)), longint'(7 * LB + 1), len, LB,
                (len + LB - 1) / LB + (len % 3 == 0 ? 1 : 0), id);
  end
  drain(400000);
  settle(2000);
  ld_gap_pct = 0;
  check_quiet();
  end_test("realign_every_offset_and_length", start_errors);
endtask

// Rows that cross one or two 4 KiB boundaries
task automatic test_page_split();
  int start_errors;
  int id;
  start_errors = errors;
  begin_test("page_split");
  set_mem(90, 90, 1, 60);
  sp_ready_pct = 90;
  for (int i = 0; i < 120; i++) begin
    int len;
    longint unsigned base;
    len  = $urandom_range(1, 6000);
    base = (rand_addr() & ~64'hFFF) + 64'h1000 - longint'($urandom_range(1, 3 * LB));
    submit_load($urandom_range(NQ - 1), $urandom_range(NQ - 1), base,
                longint'(4096 + $urandom_range(0, 3 * LB)), len, $urandom_range(1, 3), 0, id);
  end
  drain(400000);
  settle(2000);
  check_quiet();
  end_test("page_split", start_errors);
endtask

// Loads and ring reads of every queue at once under reordering
task automatic test_interleave();
  int start_errors;
  int id;
  start_errors = errors;
  begin_test("interleave_reorder");
  set_mem(75, 80, 1, 300);
  sp_ready_pct = 75;
  ld_gap_pct   = 20;
  fork
    begin
      for (int i = 0; i < 300; i++) begin
        int q;
        int len;
        q   = $urandom_range(NQ - 1);
        len = $urandom_range(1, 700);
        submit_load(q, (q + NQ * $urandom_range(1)) % NUM_CTX,
                    rand_addr() + longint'($urandom_range(LB - 1)), longint'($urandom_range(1, 3000
                    )), len, $urandom_range(1, 12), (len + LB - 1) / LB + $urandom_range(2), id);
      end
    end
    begin
      for (int i = 0; i < 150; i++) begin
        submit_ring($urandom_range(NQ - 1), rand_addr() & ~64'h3F);
        repeat ($urandom_range(20)) @(posedge clk);
      end
    end
  join
  drain(400000);
  settle(2000);
  ld_gap_pct = 0;
  check_quiet();
  end_test("interleave_reorder", start_errors);
endtask

// SLVERR and DECERR on operand and ring reads
task automatic test_read_errors();
  int start_errors;
  int id;
  longint unsigned want_addr[$];
  int want_ctx[$];
  start_errors = errors;
  begin_test("read_errors");
  set_mem(90, 90, 1, 100);
  sp_ready_pct = 90;
  u_mem.err_enable = 1'b1;
  u_mem.ar_log_addr.delete();
  u_mem.ar_log_id.delete();
  err_seen.delete();
  err_ctx_seen.delete();
  fork
    begin
      for (int i = 0; i < 120; i++) begin
        int q;
        q = $urandom_range(NQ - 1);
        submit_load(q, q, rand_addr() + longint'($urandom_range(LB - 1)), longint'($urandom_range(
                    1, 9000)), $urandom_range(1, 2000), $urandom_range(1, 4), 0, id);
      end
    end
    begin
      for (int i = 0; i < 100; i++) submit_ring($urandom_range(NQ - 1), rand_addr() & ~64'h3F);
    end
  join
  drain(400000);
  settle(2000);
  u_mem.err_enable = 1'b0;

  // Every operand burst in an error page is reported once, with its address
  for (int i = 0; i < u_mem.ar_log_addr.size(); i++) begin
    if (u_mem.ar_log_id[i] >= NQ && page_resp(u_mem.ar_log_addr[i], 1'b1) != 2'b00) begin
      want_addr.push_back(u_mem.ar_log_addr[i]);
      want_ctx.push_back(u_mem.ar_log_id[i] - NQ);
    end
  end
  if (want_addr.size() == 0) fail("no operand burst met an error page");
  if (err_seen.size() != want_addr.size()) begin
    fail($sformatf("%0d read errors reported, %0d expected", err_seen.size(), want_addr.size()));
  end
  for (int i = 0; i < want_addr.size(); i++) begin
    int hit;
    hit = -1;
    for (int j = 0; j < err_seen.size(); j++) begin
      if (err_seen[j] == want_addr[i] && err_ctx_seen[j] == want_ctx[i]) begin
        hit = j;
        break;
      end
    end
    if (hit < 0) begin
      fail($sformatf("no error reported for burst %h of context %0d", want_addr[i], want_ctx[i]));
    end else begin
      err_seen.delete(hit);
      err_ctx_seen.delete(hit);
    end
  end
  $display("  %0d operand bursts with errors reported", want_addr.size());
  check_quiet();
  end_test("read_errors", start_errors);
endtask

// Mark a context's chain read killed, and drop it if not yet presented
function automatic void mark_ring_tag_killed(int tag);
  if (ring_out[tag].busy) ring_out[tag].killed = 1'b1;
  for (int i = ring_queue.size() - 1; i >= 0; i--) begin
    if (ring_queue[i].tag == tag && !(ring_valid && i == 0)) begin
      ring_out[tag].busy = 1'b0;
      ring_queue.delete(i);
    end
  end
endfunction

// Mark a context's loads and chain read killed from this cycle on
function automatic void mark_ctx_killed(int ctx);
  foreach (loads[id]) begin
    if (loads[id].ctx == ctx && !loads[id].done && !loads[id].killed) begin
      loads[id].killed = 1'b1;
      loads[id].kill_cycle = cycle;
    end
  end
  mark_ring_tag_killed(ctx);
endfunction

function automatic void mark_queue_killed(int qid);
  foreach (loads[id]) begin
    if (loads[id].qid == qid && !loads[id].done && !loads[id].killed) begin
      loads[id].killed = 1'b1;
      loads[id].kill_cycle = cycle;
    end
  end
  for (int t = 0; t < NUM_RING_TAGS; t++) begin
    if (ring_out[t].busy && ring_out[t].qid == qid) ring_out[t].killed = 1'b1;
  end
  for (int i = ring_queue.size() - 1; i >= 0; i--) begin
    if (ring_queue[i].qid == qid && !(ring_valid && i == 0)) begin
      ring_out[ring_queue[i].tag].busy = 1'b0;
      ring_queue.delete(i);
    end
  end
endfunction

// Every killed load is reported done within a few cycles
task automatic expect_killed_done(input string what);
  repeat (24) @(posedge clk);
  foreach (loads[id]) begin
    if (loads[id].killed && loads[id].accepted && !loads[id].done) begin
      fail($sformatf("%s: killed load %0d not reported done", what, id));
    end
  end
endtask

// Wait for the context to go idle and for any request it still presents
task automatic wait_ctx_idle(input int ctx, input int limit);
  int waited;
  waited = 0;
  while (!ctx_idle[ctx] || (ld_valid && int'(ld.ctx) == ctx)) begin
    if (waited++ > limit) begin
      fail($sformatf("context %0d never idle after abort", ctx));
      break;
    end
    @(posedge clk);
  end
  // Nothing of the context is left to write, so its lines can be reused
  foreach (loads[id]) begin
    if (loads[id].ctx == ctx && loads[id].killed && loads[id].done) retire(id);
  end
endtask

// Abort one of two jobs sharing a queue in the middle of its loads
task automatic test_abort();
  int start_errors;
  int id;
  start_errors = errors;
  begin_test("abort_drops_dead_entries");
  for (int round = 0; round < 6; round++) begin
    int victim;
    int other;
    int q;
    set_mem(85, 90, 100, 400);
    sp_ready_pct = 85;
    q = 1 + round % (NQ - 1);
    victim = q;
    other = (q + 4) % NUM_CTX;
    fork
      begin
        for (int i = 0; i < 24; i++) begin
          int c;
          c = (i % 2 == 0) ? victim : other;
          submit_load(q, c, rand_addr() + longint'($urandom_range(LB - 1)), longint'($urandom_range(
                      64, 5000)), $urandom_range(1, 900), $urandom_range(1, 10), 0, id);
        end
      end
      begin
        for (int i = 0; i < 30; i++) submit_load(0, 0, rand_addr(), 64'd4096, 300, 4, 0, id);
      end
      begin
        repeat ($urandom_range(150, 900)) @(posedge clk);
        @(negedge clk);
        ctx_abort[victim] <= 1'b1;
        ctx_blocked[victim] = 1'b1;
        mark_ctx_killed(victim);
        expect_killed_done("abort");
        wait_ctx_idle(victim, 200);
        @(negedge clk);
        ctx_abort[victim] <= 1'b0;
        ctx_blocked[victim] = 1'b0;
      end
    join
    drain(400000);
    settle(4000);
    check_quiet();
  end
  end_test("abort_drops_dead_entries", start_errors);
endtask

// Kill a queue with ring reads and loads outstanding, then reuse it
task automatic test_queue_kill();
  int start_errors;
  int id;
  start_errors = errors;
  begin_test("queue_kill");
  for (int round = 0; round < 4; round++) begin
    int q;
    bit with_abort;
    q = (round * 3) % NQ;
    with_abort = round % 2 == 0;
    set_mem(90, 90, 80, 350);
    fork
      begin
        for (int i = 0; i < 20; i++) begin
          submit_load(q, q, rand_addr() + longint'($urandom_range(LB - 1)), longint'($urandom_range(
                      64, 4000)), $urandom_range(1, 800), $urandom_range(1, 6), 0, id);
          submit_ring(q, rand_addr() & ~64'h3F);
        end
      end
      begin
        for (int i = 0; i < 20; i++) begin
          int other;
          other = (q + 1) % NQ;
          submit_load(other, other, rand_addr(), 64'd640, 500, 3, 0, id);
          submit_ring(other, rand_addr() & ~64'h3F);
        end
      end
      begin
        int waited;
        repeat ($urandom_range(200, 700)) @(posedge clk);
        @(negedge clk);
        q_kill[q] <= 1'b1;
        if (with_abort) ctx_abort[q] <= 1'b1;
        q_blocked[q] = 1'b1;
        mark_queue_killed(q);
        if (with_abort) mark_ring_tag_killed(q);
        expect_killed_done("queue kill");
        // The queue stays busy until its last dead read has returned
        waited = 0;
        while (q_busy[q]) begin
          if (u_mem.id_outstanding[q] + u_mem.id_outstanding[NQ+q] == 0 && waited > 40) begin
            fail($sformatf("queue %0d busy with nothing outstanding", q));
            break;
          end
          if (u_mem.id_outstanding[q] + u_mem.id_outstanding[NQ+q] == 0) waited++;
          @(posedge clk);
        end
        wait_ctx_idle(q, 200);
        while (ring_valid && int'(ring_req.qid) == q) @(posedge clk);
        // Tags of killed ring reads are free once the queue is idle
        for (int t = 0; t < NUM_RING_TAGS; t++) begin
          if (ring_out[t].killed && ring_out[t].qid == q) ring_out[t].busy = 1'b0;
        end
        @(negedge clk);
        q_kill[q] <= 1'b0;
        ctx_abort[q] <= 1'b0;
        q_blocked[q] = 1'b0;
      end
    join
    drain(400000);
    settle(4000);
    // Use the queue again
    for (int i = 0; i < 6; i++) begin
      submit_load(q, q, rand_addr() + 64'd7, 64'd1000, 333, 3, 0, id);
      submit_ring(q, rand_addr() & ~64'h3F);
    end
    drain(100000);
    settle(2000);
    check_quiet();
  end
  end_test("queue_kill", start_errors);
endtask

// Dead reads of one queue fill its share of the tracker, another queue flows
task automatic test_dead_fill();
  int start_errors;
  int id;
  longint start_cycle;
  longint start_beats;
  real rate;
  int responses_before;
  start_errors = errors;
  begin_test("dead_entries_do_not_starve");
  set_mem(100, 100, 250, 250);
  sp_ready_pct = 100;
  u_mem.hold_id[NQ+0] = 1'b1;
  for (int i = 0; i < 12; i++) begin
    submit_load(0, 0, rand_addr(), 64'd4096, 8 * LB, 8, 0, id);
  end
  repeat (600) @(posedge clk);
  if (u_mem.id_outstanding[NQ+0] != QUEUE_CAP) begin
    fail($sformatf("queue 0 holds %0d reads, cap is %0d", u_mem.id_outstanding[NQ+0], QUEUE_CAP));
  end

  // Kill queue 0, leaving its reads dead but outstanding
  @(negedge clk);
  q_kill[0] <= 1'b1;
  ctx_abort[0] <= 1'b1;
  q_blocked[0] = 1'b1;
  mark_queue_killed(0);
  expect_killed_done("dead fill");
  wait_ctx_idle(0, 200);
  @(negedge clk);
  ctx_abort[0] <= 1'b0;

  // Another queue streams with the remaining entries
  start_cycle = cycle;
  start_beats = u_mem.beats_sent;
  responses_before = ring_responses;
  fork
    begin
      for (int i = 0; i < 24; i++) submit_load(1, 1, rand_addr(), 64'd4096, 8 * LB, 16, 0, id);
    end
    begin
      for (int i = 0; i < 40; i++) begin
        submit_ring(2, rand_addr() & ~64'h3F);
        repeat (20) @(posedge clk);
      end
    end
  join
  drain(200000);
  rate = real'(u_mem.beats_sent - start_beats) / real'(cycle - start_cycle);
  $display("  queue 1 beside 32 dead reads: %0.3f beats/cycle over %0d cycles", rate,
           cycle - start_cycle);
  if (rate < 0.5) fail("queue 1 starved by dead reads");
  if (ring_responses - responses_before != 40) fail("ring reads starved by dead reads");
  if (!q_busy[0]) fail("queue 0 not busy with dead reads outstanding");

  // Let the dead data arrive and be dropped
  u_mem.hold_id[NQ+0] = 1'b0;
  settle(4000);
  if (q_busy[0]) fail("queue 0 busy after its dead reads returned");
  @(negedge clk);
  q_kill[0] <= 1'b0;
  q_blocked[0] = 1'b0;
  repeat (4) @(posedge clk);
  check_quiet();
  end_test("dead_entries_do_not_starve", start_errors);
endtask

// R beats on IDs with nothing outstanding
task automatic test_stray();
  int start_errors;
  int strays_before;
  int id;
  start_errors  = errors;
  strays_before = stray_count;
  begin_test("stray_beats");
  set_mem(100, 100, 20, 60);
  u_mem.inject_stray(NQ);
  u_mem.inject_stray(0);
  u_mem.inject_stray((1 << AXI_ID_W) - 1);
  repeat (20) @(posedge clk);
  // One more in the middle of traffic on other IDs
  for (int i = 0; i < 4; i++) submit_load(1, 1, rand_addr(), 64'd512, 200, 4, 0, id);
  repeat (10) @(posedge clk);
  u_mem.inject_stray(NQ + 3);
  drain(20000);
  settle(2000);
  if (stray_count - strays_before != 4) begin
    fail($sformatf("%0d stray pulses for 4 stray beats", stray_count - strays_before));
  end
  check_quiet();
  end_test("stray_beats", start_errors);
endtask

// Beats a cycle at 250 cycles of latency and 10 % ready backpressure
task automatic measure(input string name, input int queues, input int row_bytes, input int offset,
                       input int beats_per_queue, output real rate);
  longint start_cycle;
  longint start_beats;
  longint start_lines;
  longint end_cycle;
  longint quarter_cycle;
  longint quarter_beats;
  longint three_quarter_cycle;
  longint three_quarter_beats;
  longint total;
  int id;
  int rows;
  set_mem(90, 100, 250, 250);
  sp_ready_pct = 90;
  start_cycle = cycle;
  start_beats = u_mem.beats_sent;
  start_lines = lines_total;
  // Size loads so that 32 of them fit in the scratchpad at once
  rows = NUM_LINES / 32 / ((row_bytes + LB - 1) / LB);
  if (rows > 32) rows = 32;
  total = longint'(beats_per_queue / (rows * row_bytes / LB) * queues * rows)
          * longint'((row_bytes + offset + LB - 1) / LB);
  quarter_cycle = 0;
  three_quarter_cycle = 0;
  fork
    begin
      while (u_mem.beats_sent - start_beats < total / 4) @(posedge clk);
      quarter_cycle = cycle;
      quarter_beats = u_mem.beats_sent;
      while (u_mem.beats_sent - start_beats < total * 3 / 4) @(posedge clk);
      three_quarter_cycle = cycle;
      three_quarter_beats = u_mem.beats_sent;
    end
  join_none
  for (int i = 0; i < beats_per_queue / (rows * row_bytes / LB); i++) begin
    for (int q = 0; q < queues; q++) begin
      submit_load(q, q, (rand_addr() & ~longint'(LB - 1)) + longint'(offset),
                  longint'(2 * row_bytes), row_bytes, rows, 0, id);
    end
  end
  drain(400000);
  end_cycle = cycle;
  if (u_mem.beats_sent - start_beats != total)
    fail("throughput run read an unexpected number of beats");
  // Steady rate over the middle half of the beats
  rate = real'(three_quarter_beats - quarter_beats) / real'(three_quarter_cycle - quarter_cycle);
  $display("  throughput %-30s %0.3f beats/cycle over the middle half", name, rate);
  $display("             %0d beats, %0d lines in %0d cycles from the first request", total,
           lines_total - start_lines, end_cycle - start_cycle);
  settle(2000);
endtask

task automatic test_throughput();
  int  start_errors;
  real rate;
  start_errors = errors;
  begin_test("throughput_250_latency");
  measure("8-beat rows, one queue", 1, 8 * LB, 0, 8192, rate);
  if (rate < 0.8) fail("8-beat rows below 0.8 beats/cycle");
  measure("8 lines at offset 5, one queue", 1, 8 * LB, 5, 8192, rate);
  if (rate < 0.8) fail("unaligned 8-line rows below 0.8 beats/cycle");
  measure("4-beat rows, one queue", 1, 4 * LB, 0, 4096, rate);
  measure("4-beat rows, two queues", 2, 4 * LB, 0, 2048, rate);
  // The small build's scratchpad holds too few lines for two queues' loads
  // in flight at this latency, so the bound applies to the shipped builds
  if (NUM_LINES >= 4096 && rate < 0.75) fail("4-beat rows on two queues below 0.75 beats/cycle");
  check_quiet();
  end_test("throughput_250_latency", start_errors);
endtask

// Block reset in the middle of traffic, memory model reset with it
task automatic test_reset();
  int start_errors;
  int id;
  bit accepted_in_reset;
  start_errors = errors;
  begin_test("reset_mid_traffic");
  set_mem(90, 90, 20, 200);
  sp_ready_pct = 90;
  for (int i = 0; i < 12; i++) begin
    submit_load(i % NQ, i % NQ, rand_addr() + 64'd3, 64'd700, 500, 6, 0, id);
    submit_ring(i % NQ, rand_addr() & ~64'h3F);
  end
  repeat (300) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  accepted_in_reset = 1'b0;
  // Synchronous reset takes hold at the first edge
  @(posedge clk);
  repeat (6) begin
    @(posedge clk);
    if (ld_ready || ring_ready || rready || arvalid || sp_valid || ring_rsp_valid
        || ld_done_valid || err_valid) begin
      accepted_in_reset = 1'b1;
    end
  end
  if (accepted_in_reset) fail("a port was active during reset");
  // Forget everything that was in flight
  issue_queue.delete();
  ring_queue.delete();
  loads.delete();
  expected.delete();
  for (int t = 0; t < NUM_TAGS; t++) tag_owner[t] = -1;
  for (int t = 0; t < NUM_RING_TAGS; t++) ring_out[t].busy = 1'b0;
  for (int i = 0; i < NUM_LINES; i++) line_busy[i] = 1'b0;
  for (int q = 0; q < NQ; q++) model_q_out_d[q] = 0;
  // Offer a load and a ring read in the first cycle after reset
  submit_load(1, 1, rand_addr() + 64'd9, 64'd300, 200, 3, 0, id);
  submit_ring(2, rand_addr() & ~64'h3F);
  @(negedge clk);
  rst_n = 1'b1;
  drain(20000);
  settle(2000);
  check_quiet();
  end_test("reset_mid_traffic", start_errors);
endtask

// A chain read of an aborted context never answers the next job of that context
task automatic test_walker_abort();
  int start_errors;
  start_errors = errors;
  begin_test("walker_abort");
  for (int round = 0; round < 6; round++) begin
    int c;
    int q;
    c = (3 * round + 1) % NUM_CTX;
    q = round % NQ;
    set_mem(100, 100, 300, 500);

    // Issue the first job's read under the context's tag
    ring_out[c].busy = 1'b1;
    ring_out[c].qid = q;
    ring_out[c].addr = rand_addr() & ~64'h3F;
    ring_out[c].killed = 1'b0;
    ring_queue.push_back('{tag: c, qid: q, addr: ring_out[c].addr});
    while (ring_queue.size() != 0) @(posedge clk);
    repeat ($urandom_range(5, 200)) @(posedge clk);

    // Abort and release the context while the read is out
    @(negedge clk);
    ctx_abort[c] <= 1'b1;
    mark_ring_tag_killed(c);
    repeat (6) @(posedge clk);
    @(negedge clk);
    ctx_abort[c] <= 1'b0;
    ring_out[c].busy = 1'b0;

    // The next job of the context reads another block on the same ID
    set_mem(100, 100, 1, 20);
    ring_out[c].busy = 1'b1;
    ring_out[c].addr = rand_addr() & ~64'h3F;
    ring_out[c].killed = 1'b0;
    ring_queue.push_back('{tag: c, qid: q, addr: ring_out[c].addr});
    drain(20000);
    settle(2000);
    if (ring_out[c].busy) fail($sformatf("context %0d got no answer to its new read", c));
    check_quiet();
  end
  end_test("walker_abort", start_errors);
endtask

// Operand reads are reported in the cycle they first show at the port, never for a job that
// was stopped while its read waited for the AR handshake
task automatic test_read_report();
  int start_errors;
  int id;
  int c_stale;
  start_errors = errors;
  begin_test("read_report");

  // First read of a context behind ring reads, with the AR ready low 70 % of cycles
  set_mem(30, 100, 20, 60);
  sp_ready_pct = 100;
  for (int round = 0; round < 8; round++) begin
    int c;
    int q;
    c = round % NUM_CTX;
    q = round % NQ;
    first_ar_cycle[c] = -1;
    first_shown_cycle[c] = -1;
    for (int i = 0; i < 4; i++) submit_ring((q + 1) % NQ, rand_addr() & ~64'h3F);
    repeat ($urandom_range(0, 6)) @(posedge clk);
    submit_load(q, c, rand_addr() + longint'($urandom_range(LB - 1)), 64'd4096,
                $urandom_range(1, 4 * LB), $urandom_range(1, 4), 0, id);
    drain(20000);
    settle(2000);
    $display("  context %0d: first operand AR shows at cycle %0d, its read is reported at cycle %0d",
             c, first_ar_cycle[c], first_shown_cycle[c]);
    if (first_ar_cycle[c] < 0 || first_shown_cycle[c] != first_ar_cycle[c]) begin
      fail($sformatf("context %0d read reported %0d cycles after its AR showed", c,
                     first_shown_cycle[c] - first_ar_cycle[c]));
    end
  end

  // Fill the AR output register and its skid entry while the AR ready is low: the read of
  // context 0 shows, the read of context 1 waits behind it
  set_mem(0, 100, 20, 60);
  repeat (4) @(posedge clk);
  c_stale = 1;
  submit_load(0, 0, rand_addr(), 64'd4096, LB, 1, 0, id);
  repeat (20) @(posedge clk);
  submit_load(1, c_stale, rand_addr(), 64'd4096, LB, 1, 0, id);
  repeat (40) @(posedge clk);
  if (!arvalid) fail("no AR waits at the port");

  // Stop and release context 1, then give it a new job on another queue
  @(negedge clk);
  ctx_abort[c_stale] <= 1'b1;
  ctx_blocked[c_stale] = 1'b1;
  mark_ctx_killed(c_stale);
  expect_killed_done("read report");
  wait_ctx_idle(c_stale, 200);
  @(negedge clk);
  ctx_abort[c_stale] <= 1'b0;
  ctx_blocked[c_stale] = 1'b0;
  reads_shown[c_stale] = 0;
  first_ar_cycle[c_stale] = -1;
  first_shown_cycle[c_stale] = -1;
  submit_load(2, c_stale, rand_addr(), 64'd4096, LB, 1, 0, id);
  repeat (20) @(posedge clk);

  // The stopped job's read shows first and is not reported, the new job's read is
  set_mem(100, 100, 20, 60);
  drain(20000);
  settle(2000);
  if (reads_shown[c_stale] != 1 || first_shown_cycle[c_stale] != first_ar_cycle[c_stale]) begin
    fail($sformatf("context %0d: %0d reads reported, the first at cycle %0d for its AR at cycle %0d",
                   c_stale, reads_shown[c_stale], first_shown_cycle[c_stale],
                   first_ar_cycle[c_stale]));
  end
  check_quiet();
  end_test("read_report", start_errors);
endtask

task automatic run_tests();
  test_ring();
  test_realign();
  test_page_split();
  test_interleave();
  test_read_errors();
  test_abort();
  test_walker_abort();
  test_read_report();
  test_queue_kill();
  test_dead_fill();
  test_stray();
  test_reset();
  test_throughput();
endtask
