// Log floods, acknowledgement races and port limits

// Block reset alone with reads and whole write bursts open. The late R beats and B
// responses arrive together and overflow the log while it is being popped.
task automatic test_top_log_stray_flood();
  bit [31:0] value;
  bit [31:0] overflow;
  bit [31:0] counted;
  log_entry_t entries[$];
  log_entry_t rest[$];
  longint unsigned r_before;
  longint unsigned b_before;
  longint unsigned stray_r;
  longint unsigned stray_b;
  longint unsigned start;
  int unsigned b_entries = 0;
  int unsigned queues[$];
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min  = 200;
  u_mem.cfg.read_latency_max  = 400;
  u_mem.cfg.write_latency_min = 200;
  u_mem.cfg.write_latency_max = 400;
  for (int q = 0; q < 2; q++) begin
    rings[q].setup(8);
    for (int j = 0; j < 2; j++)
      post_and_ring(q, gemm_job($sformatf("flood_%0d_%0d", q, j), 40, 40, 64));
  end

  // Wait for many reads and a write that waits only for its response
  start = cycle;
  while (!(u_mem.outstanding_reads() >= 12 && u_mem.outstanding_writes() > 0 &&
           u_mem.w_wait.size() == 0 && u_mem.w_early.size() == 0)) begin
    @(posedge clk);
    if (cycle - start > 300_000) begin
      abx_tb_report::error("no moment with 12 reads and a complete write burst outstanding");
      return;
    end
  end
  $display("[%0t] block reset alone with %0d reads and %0d writes outstanding", $time,
           u_mem.outstanding_reads(), u_mem.outstanding_writes());

  // Hold the reset until every response is due, so they arrive back to back
  rst_n <= 1'b0;
  @(posedge clk);
  @(negedge clk);
  r_before = u_mem.stats.r_beats;
  b_before = u_mem.stats.b_count;
  wait_cycles(500);
  rst_n <= 1'b1;
  wait_cycles(1);
  rebuild_env();

  // Pop the oldest entry whenever there is one, as fast as the port allows
  axil.max_valid_delay = 0;
  axil.max_ready_delay = 0;
  start = cycle;
  forever begin
    axil.read32(16'(ABX_ERR_INFO), value);
    if ((value & 32'(ABX_ERR_INFO_VALID)) != 0) begin
      entries.push_back('{value[7:0], int'(value[10:8]), value[31:16], 0});
      axil.write32(16'(ABX_ERR_POP), 32'h1);
    end else if (u_mem.outstanding_reads() == 0 && u_mem.outstanding_writes() == 0) begin
      break;
    end
    if (cycle - start > 100_000) begin
      abx_tb_report::error($sformatf("late responses still open after 100,000 cycles, %s",
                                     mem_state()));
      break;
    end
  end
  wait_cycles(50);
  read_error_log(rest);
  axil.read32(16'(ABX_ERR_OVERFLOW), overflow);
  axil.read32(16'(ABX_STRAY_RESPONSE), counted);
  stray_r = u_mem.stats.r_beats - r_before;
  stray_b = u_mem.stats.b_count - b_before;
  $display("[%0t] %0d late R beats and %0d late B responses: %0d popped, %0d left, overflow %0d",
           $time, stray_r, stray_b, entries.size(), rest.size(), overflow);

  // Every stray is counted once, and logged or dropped as overflow
  abx_tb_report::check(stray_r > 0 && stray_b > 0, $sformatf(
                       "the reset left %0d R beats and %0d B responses, both kinds are needed",
                       stray_r, stray_b));
  abx_tb_report::check(counted == stray_r + stray_b, $sformatf(
                       "STRAY_RESPONSE %0d for %0d late responses", counted, stray_r + stray_b));
  abx_tb_report::check(entries.size() + rest.size() + overflow == stray_r + stray_b, $sformatf(
                       "%0d entries and overflow %0d for %0d late responses",
                       entries.size() + rest.size(), overflow, stray_r + stray_b));
  abx_tb_report::check(overflow > 0, $sformatf(
                       "no overflow with %0d strays against a 16-entry log popped every few cycles",
                       stray_r + stray_b));
  foreach (rest[i]) begin
    abx_tb_report::check(rest[i].addr == 0, $sformatf(
                         "stray entry with address %h", rest[i].addr));
    entries.push_back(rest[i]);
  end
  foreach (entries[i]) begin
    bit [15:0] head = entries[i].head;
    if ((head & 16'(ABX_STRAY_HEAD_B)) != 0) b_entries++;
    abx_tb_report::check(
        entries[i].code == ABX_LOG_STRAY_RESPONSE && entries[i].queue == 0 &&
            (head & ~16'(ABX_STRAY_HEAD_B | ABX_STRAY_HEAD_ID_MASK)) == 0 &&
            int'(head & 16'(ABX_STRAY_HEAD_ID_MASK)) < 2 * NUM_QUEUES,
        $sformatf("log entry %0d: code %h queue %0d head %h", i, entries[i].code,
                  entries[i].queue, head));
  end
  abx_tb_report::check(b_entries <= stray_b && entries.size() - b_entries <= stray_r, $sformatf(
                       "%0d B and %0d R entries for %0d B and %0d R strays", b_entries,
                       entries.size() - b_entries, stray_b, stray_r));

  // The block starts again cleanly
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(8);
  queues = '{0, 1};
  smoke_jobs(queues, "after_flood");
  finish_rings(300_000);
endtask

// IRQ_ACK writes back to back while completions arrive. An acknowledgement of
// COUNT 0 removes nothing, and acknowledging what was read loses nothing.
task automatic test_top_irq_ack_race();
  localparam int unsigned JOBS = 24;
  int unsigned pending;
  int unsigned acked = 0;
  int unsigned writes = 0;
  bit error;
  bit expired;
  bit line;
  bit done;
  build_env();
  dut_memory();
  rings[0].setup(16);
  qwrite(0, ABX_Q_IRQ_CTRL, ABX_Q_IRQ_CTRL_ENABLE);
  qwrite(0, ABX_Q_IRQ_TIMER, 0);
  axil.max_valid_delay = 0;
  axil.max_ready_delay = 0;

  // Acknowledge nothing, continuously, while the jobs complete
  done = 0;
  fork
    begin
      for (int i = 0; i < JOBS; i++)
        post_and_ring(0, gemm_job($sformatf("ack_zero_%0d", i), 1 + $urandom % 9,
                                  1 + $urandom % 9, 1 + $urandom % 24));
      rings[0].drain(400_000);
      done = 1;
    end
    begin
      // Leave the port free for a cycle between writes, so doorbells get through
      while (!done) begin
        qwrite(0, ABX_Q_IRQ_ACK, 0);
        writes++;
        wait_cycles(2);
      end
    end
  join
  wait_cycles(16);
  irq_status(0, pending, error, expired, line);
  $display("[%0t] %0d acknowledgements of 0 beside %0d completions, PENDING %0d", $time, writes,
           JOBS, pending);
  abx_tb_report::check(pending == JOBS && !error && !line && !irq[0], $sformatf(
                       "after %0d completions and only COUNT 0 acknowledgements: PENDING %0d error %0d irq %0d o_irq %0d",
                       JOBS, pending, error, line, irq[0]));

  // Acknowledge what was read, with a threshold, while more jobs complete
  qwrite(0, ABX_Q_IRQ_CTRL, ABX_Q_IRQ_CTRL_ENABLE | (4 << ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT));
  done = 0;
  fork
    begin
      for (int i = 0; i < JOBS; i++)
        post_and_ring(0, gemm_job($sformatf("ack_read_%0d", i), 1 + $urandom % 9,
                                  1 + $urandom % 9, 1 + $urandom % 24));
      rings[0].drain(400_000);
      done = 1;
    end
    begin
      while (!done) begin
        irq_status(0, pending, error, expired, line);
        if (pending != 0) begin
          qwrite(0, ABX_Q_IRQ_ACK, pending);
          acked += pending;
        end
        wait_cycles(2);
      end
    end
  join
  wait_cycles(16);
  irq_status(0, pending, error, expired, line);
  $display("[%0t] %0d acknowledged and PENDING %0d for %0d completions", $time, acked, pending,
           2 * JOBS);
  abx_tb_report::check(acked + pending == 2 * JOBS, $sformatf(
                       "%0d acknowledged and PENDING %0d for %0d completions", acked, pending,
                       2 * JOBS));
  abx_tb_report::check(line == (pending >= 4) && irq[0] == (pending >= 4), $sformatf(
                       "PENDING %0d against THRESHOLD 4 with IRQ %0d and o_irq %0d", pending,
                       line, irq[0]));
  finish_rings(100_000);
endtask

// Reads and writes pile up towards the port limits behind slow memory, and never
// pass them. Slow reads meet operand loads of every queue with padded rows, each
// row its own burst. Slow write responses meet many one-row D descriptors of small
// jobs on every queue.
task automatic test_top_port_limits();
  int unsigned jobs = 0;
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min  = 1500;
  u_mem.cfg.read_latency_max  = 1800;
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 20;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    rings[q].setup(16);
    for (int j = 0; j < 3; j++) begin
      abx_job job = gemm_job($sformatf("slow_reads_q%0d_%0d", q, j),
                             4 * abx_cfg_pkg::ARRAY_ROWS + $urandom % abx_cfg_pkg::ARRAY_ROWS,
                             2 * abx_cfg_pkg::ARRAY_COLS + $urandom % abx_cfg_pkg::ARRAY_COLS,
                             abx_cfg_pkg::K_STEP + $urandom % abx_cfg_pkg::K_STEP);
      job.cmd.a_transposed = j % 2;
      job.cmd.b_transposed = j / 2;
      place_operands(job, 2 * BEAT_BYTES + 8, 2 * BEAT_BYTES + 8);
      post_and_ring(q, job, 1 + j);
      jobs++;
    end
  end
  finish_rings(4_000_000);
  $display("[%0t] slow reads: at most %0d reads and %0d writes outstanding", $time,
           u_mem.stats.max_reads_seen, u_mem.stats.max_writes_seen);

  // Many small jobs, one D row per descriptor, with slow write responses
  u_mem.cfg.read_latency_min  = 2;
  u_mem.cfg.read_latency_max  = 40;
  u_mem.cfg.write_latency_min = 1500;
  u_mem.cfg.write_latency_max = 1800;
  for (int q = 0; q < NUM_QUEUES; q++) begin
    for (int j = 0; j < 8; j++) begin
      int unsigned rows = 2 + $urandom % (ABX_CHAIN_MAX_DBUF - 1);
      abx_job job = gemm_job($sformatf("slow_writes_q%0d_%0d", q, j), rows,
                             1 + $urandom % abx_cfg_pkg::ARRAY_COLS, 1 + $urandom % 16);
      post_and_ring(q, job, rows);
      jobs++;
    end
  end
  finish_rings(4_000_000);
  $display("[%0t] %0d jobs: at most %0d reads and %0d writes outstanding", $time, jobs,
           u_mem.stats.max_reads_seen, u_mem.stats.max_writes_seen);
  abx_tb_report::check(
      u_mem.stats.max_reads_seen <= 64 && u_mem.stats.max_writes_seen <= 32, $sformatf(
      "%0d reads and %0d writes outstanding against 64 and 32", u_mem.stats.max_reads_seen,
      u_mem.stats.max_writes_seen));
  abx_tb_report::check(scoreboard.checked == jobs, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, jobs));
endtask
