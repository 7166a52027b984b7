// Error response, queue reset and block reset tests

// SLVERR and DECERR on operand reads fail only their job, with detail and address
task automatic test_top_operand_read_error();
  int unsigned posted = 0;
  int unsigned cases = abx_cfg_pkg::FP_ENABLE ? 6 : 4;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(16);
  for (int c = 0; c < cases; c++) begin
    int unsigned q = c % 2;
    abx_job bad = gemm_job(
        $sformatf(
            "read_error_%0d", c
        ),
        2 * abx_cfg_pkg::ARRAY_ROWS + 3,
        abx_cfg_pkg::ARRAY_COLS + 5,
        70
    );
    abx_job good = gemm_job($sformatf("after_read_error_%0d", c), 5, 6, 7);
    abx_cmd cmd = bad.cmd;
    bit [1:0] resp = c % 2 ? ABX_AXI_DECERR : ABX_AXI_SLVERR;
    longint unsigned low;
    int detail;
    cmd.a_transposed = c % 2;
    cmd.b_transposed = c / 2 % 2;
    if (c >= 4) begin
      cmd.in_format  = ABX_IN_MXFP4;
      cmd.out_format = ABX_OUT_FP32;
    end
    if (c == 2 || c == 3) begin
      cmd.out_format   = ABX_OUT_INT8;
      cmd.bias_enable  = 1;
      cmd.scale_enable = 1;
      make_vectors(cmd, 0);
    end
    place_operands(bad, 4, 40);

    // One byte in the middle of the operand, vector or scales that fails
    case (c)
      0: begin
        bit high;
        if (cmd.a_transposed)
          element_place(cmd, cmd.a_addr, cmd.lda, cmd.k / 2, cmd.m / 2, low, high);
        else element_place(cmd, cmd.a_addr, cmd.lda, cmd.m / 2, cmd.k / 2, low, high);
        detail = ABX_RD_A;
      end
      1: begin
        bit high;
        if (cmd.b_transposed)
          element_place(cmd, cmd.b_addr, cmd.ldb, cmd.n - 1, cmd.k - 1, low, high);
        else element_place(cmd, cmd.b_addr, cmd.ldb, cmd.k - 1, cmd.n - 1, low, high);
        detail = ABX_RD_B;
      end
      2: begin
        low = cmd.bias_addr + 4 * (cmd.n - 1);
        detail = ABX_RD_BIAS;
      end
      3: begin
        low = cmd.scale_addr + 8;
        detail = ABX_RD_SCALE;
      end
      4: begin
        low = mx_scale_addr(cmd, 0, cmd.m - 1, 1);
        detail = ABX_RD_A_SCALES;
      end
      default: begin
        // The last block's scales, far enough from B that no beat holds both
        low = mx_scale_addr(cmd, 1, cmd.n - 1, (cmd.k - 1) / 32);
        detail = ABX_RD_B_SCALES;
      end
    endcase
    u_mem.cfg.add_error(low, low, resp, 1, 0);
    rings[q].build(bad);
    rings[q].post(bad);
    expect_model_code(bad, ABX_ST_READ_ERROR, detail);
    $display("[%0t] %s: error response %0d at %h, model fault %h..%h", $time, bad.describe(), resp,
             low, bad.exp_fault_burst, bad.exp_fault_beat);
    rings[q].build(good);
    rings[q].post(good);
    rings[q].notify();
    rings[q].drain(150_000);
    u_mem.cfg.errors.delete();
    posted += 2;
    if (rings[q].pending.size() != 0) begin
      abx_tb_report::error(
          $sformatf("%s: queue %0d stopped, ending the test, %s", bad.describe(), q, mem_state()));
      return;
    end
  end
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));
endtask

// SLVERR and DECERR on a D write fail only their job with the burst address
task automatic test_top_dwrite_error();
  int unsigned posted = 0;
  log_entry_t entries[$];
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(16);
  for (int c = 0; c < 4; c++) begin
    int unsigned q = c % 2;
    abx_job bad = gemm_job(
        $sformatf(
            "write_error_%0d", c
        ),
        abx_cfg_pkg::ARRAY_ROWS * 2 + 1,
        abx_cfg_pkg::ARRAY_COLS * 2,
        20 + c
    );
    abx_job good = gemm_job($sformatf("after_write_error_%0d", c), 4, 3, 9);
    abx_cmd cmd = bad.cmd;
    bit [1:0] resp = c % 2 ? ABX_AXI_DECERR : ABX_AXI_SLVERR;
    int unsigned row = c == 0 ? 0 : (c == 1 ? cmd.m - 1 : 1 + $urandom % (cmd.m - 2));
    longint unsigned low;

    // Rows far enough apart that no other row shares the failing beat
    cmd.out_format = c < 2 ? ABX_OUT_INT32 : ABX_OUT_FP32;
    cmd.ldd = cmd.n + 2 * BEAT_BYTES;
    place_operands(bad);
    rings[q].build(bad, c == 3 ? 3 : 1);
    low = bad.d_row_addr(row) + $urandom % cmd.d_row_bytes();
    u_mem.cfg.add_error(low, low, resp, 0, 1);
    rings[q].post(bad);
    expect_model_code(bad, ABX_ST_WRITE_ERROR, ABX_WR_D);
    rings[q].build(good);
    rings[q].post(good);
    rings[q].notify();
    rings[q].drain(150_000);
    u_mem.cfg.errors.delete();
    posted += 2;
    if (rings[q].pending.size() != 0) begin
      abx_tb_report::error(
          $sformatf("%s: queue %0d stopped, ending the test, %s", bad.describe(), q, mem_state()));
      return;
    end

    // The failure is logged with the status block's address
    read_error_log(entries);
    if (entries.size() != 1 || entries[0].code != ABX_ST_WRITE_ERROR || entries[0].queue != q)
      abx_tb_report::error($sformatf("%s: error log holds%s", bad.describe(), log_text(entries)));
    entries.delete();
  end
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));
endtask

// A used-ring DECERR puts only its queue into needs-reset, the others go on
task automatic test_top_needs_reset_isolation();
  abx_ring_drv faulty;
  abx_job returned[$];
  log_entry_t entries[$];
  longint unsigned used_base;
  bit [31:0] value;
  int index;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  faulty = rings[0];

  // The first used element sits alone in its beat, after used.flags and used.idx
  used_base = u_mem.store.alloc(64 + 8 * 8 + BEAT_BYTES, BEAT_BYTES) + BEAT_BYTES - 4;
  setup_queue_at(0, 8, used_base);
  rings[1].setup(16);
  u_mem.cfg.add_error(used_base + 4, used_base + 11, ABX_AXI_DECERR, 0, 1);
  for (int i = 0; i < 5; i++) begin
    abx_job job = gemm_job($sformatf("faulty_%0d", i), 10 + 3 * i, 12, 40);
    faulty.build(job, 1, 1);
    faulty.post(job);
  end
  faulty.notify(1);
  post_and_ring(1, gemm_job("neighbour_0", 20, 20, 60));
  wait_qstatus(0, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 300_000);
  $display("[%0t] queue 0 in needs-reset, STATUS %h", $time, value);
  abx_tb_report::check(!value[0], $sformatf("queue 0 still enabled in needs-reset (%h)", value));
  abx_tb_report::check(value[15:8] == ABX_LOG_RING_WRITE_ERROR, $sformatf(
                       "LAST_ERROR %h", value[15:8]));
  qread(0, ABX_Q_IRQ_STATUS, value);
  abx_tb_report::check(value[16], $sformatf("IRQ_STATUS.ERROR clear in needs-reset (%h)", value));

  // Other queues keep running and reuse the contexts the faulty queue gave up
  for (int i = 1; i < 6; i++)
    post_and_ring(1, gemm_job($sformatf("neighbour_%0d", i), 9 + i, 7 + 2 * i, 30 + i));
  faulty.notify(1);
  rings[1].drain(150_000);
  if (rings[1].pending.size() != 0) begin
    abx_tb_report::error($sformatf(
                         "queue 1 stalled while queue 0 is in needs-reset, %0d of 6 jobs back, %s",
                         rings[1].completed,
                         mem_state()
                         ));
    return;
  end
  abx_tb_report::check(faulty.mem.read16(faulty.geom.used_idx_addr()) == 0,
                       "the faulty queue wrote used.idx");

  read_error_log(entries);
  index = find_log(entries, ABX_LOG_RING_WRITE_ERROR, 0);
  if (index < 0)
    abx_tb_report::error($sformatf("no RING_WRITE_ERROR for queue 0, log holds%s", log_text(entries)
                         ));
  else
    abx_tb_report::check(
        entries[index].addr == used_base + 4, $sformatf(
        "RING_WRITE_ERROR address %h, burst at %h", entries[index].addr, used_base + 4));
  foreach (entries[i])
    abx_tb_report::check(entries[i].queue == 0, $sformatf(
                         "log entry of queue %0d: code %h", entries[i].queue, entries[i].code));

  // Doorbell and enable are dropped until the reset, which returns the held jobs
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  qread(0, ABX_Q_STATUS, value);
  abx_tb_report::check(value[2] && !value[0], $sformatf("enable left needs-reset: %h", value));
  u_mem.cfg.errors.delete();
  post_and_ring(1, gemm_job("neighbour_during_reset", 30, 17, 50));
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 300_000);
  abx_tb_report::check(value[15:8] == 0, $sformatf("LAST_ERROR %h at RESET_DONE", value[15:8]));
  void'(collect_returns(faulty, 1, returned));
  $display("[%0t] reset returned %0d jobs", $time, returned.size());
  abx_tb_report::check(returned.size() >= 1, "the queue reset returned no job");
  if (returned.size() >= 1)
    abx_tb_report::check(returned[0].status[0] == ABX_ST_OK, $sformatf(
                         "the finished first job returned code %h", returned[0].status[0]));
  qread(0, ABX_Q_IRQ_STATUS, value);
  qwrite(0, ABX_Q_IRQ_ACK, ABX_Q_IRQ_ACK_ERROR | 32'hFFFF);
  rings[1].drain(300_000);
  monitor.update();

  // The queue works again on fresh rings
  resetup(0, 8);
  post_and_ring(0, gemm_job("faulty_after_reset", 7, 7, 7));
  finish_rings(300_000);
endtask

// Queue reset while a job computes: every accepted job comes back, the queue idles
task automatic test_top_queue_reset_mid_job();
  abx_ring_drv ring;
  abx_job returned[$];
  bit [31:0] value;
  bit [31:0] accepted;
  bit seen;
  longint unsigned done_cycle;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  ring = rings[2];
  rings[1].setup(16);
  for (int round = 0; round < 3; round++) begin
    resetup(2, 16);
    for (int i = 0; i < 6; i++) begin
      abx_job job = gemm_job(
          $sformatf(
              "reset_r%0d_%0d", round, i
          ),
          2 * abx_cfg_pkg::ARRAY_ROWS + i,
          2 * abx_cfg_pkg::ARRAY_COLS + 3,
          80
      );
      ring.build(job, 1 + i % 2, i % 3 == 0);
      ring.post(job);
    end
    ring.notify(1);
    post_and_ring(1, gemm_job($sformatf("bystander_%0d", round), 30, 20, 40));
    wait_operand_read(2, u_mem.log.reads.size(), 200_000, seen);
    wait_cycles($urandom % (round == 0 ? 50 : 3000));
    qread(2, ABX_Q_LAST_AVAIL, accepted);
    qwrite(2, ABX_Q_CTRL, ABX_Q_CTRL_RESET | (round == 2 ? ABX_Q_CTRL_ENABLE : 0));
    qread(2, ABX_Q_STATUS, value);
    abx_tb_report::check((value[3] || value[4]) && !value[0], $sformatf(
                         "STATUS right after the reset write: %h", value));
    wait_qstatus(2, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 100_000);
    if (!value[4]) return;
    abx_tb_report::check(value[15:8] == 0, $sformatf("LAST_ERROR %h at RESET_DONE", value[15:8]));
    done_cycle = cycle;
    void'(collect_returns(ring, 1, returned));
    $display("[%0t] round %0d: %0d accepted before the reset, %0d returned", $time, round,
             accepted, ring.completed);
    abx_tb_report::check(ring.completed >= accepted && ring.completed <= 4 + accepted, $sformatf(
                         "%0d returned, LAST_AVAIL was %0d", ring.completed, accepted));

    // Indices are back at zero and nothing moves on the queue
    qread(2, ABX_Q_LAST_AVAIL, value);
    abx_tb_report::check(value == 0, $sformatf("LAST_AVAIL %0d after the reset", value));
    qread(2, ABX_Q_USED_IDX, value);
    abx_tb_report::check(value == 0, $sformatf("USED_IDX %0d after the reset", value));
    wait_cycles(1000);
    abx_tb_report::check(
        ring_traffic_since(2, done_cycle) == 0, $sformatf(
        "%0d queue transactions after RESET_DONE", ring_traffic_since(2, done_cycle)));
    monitor.update();
    ring.finished.delete();
    returned.delete();
  end
  resetup(2, 16);
  post_and_ring(2, gemm_job("reset_after", 9, 9, 9));
  finish_rings(300_000);
endtask

// Queue reset while a D burst is half written
task automatic test_top_queue_reset_tile_store();
  abx_ring_drv ring;
  abx_job returned[$];
  bit [31:0] value;
  bit seen;
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 30;
  ring = rings[0];
  rings[3].setup(8);
  for (int round = 0; round < 3; round++) begin
    int unsigned writes_before = u_mem.log.writes.size();
    resetup(0, 16);
    for (int i = 0; i < 3; i++) begin
      abx_job job = gemm_job(
          $sformatf(
              "store_r%0d_%0d", round, i
          ),
          3 * abx_cfg_pkg::ARRAY_ROWS,
          abx_cfg_pkg::SUPER_N + 8,
          20
      );
      job.cmd.out_format = ABX_OUT_FP32;
      job.cmd.ldd = job.cmd.n + 64;
      ring.build(job, 2);
      ring.post(job);
    end
    ring.notify(1);
    post_and_ring(3, gemm_job($sformatf("store_bystander_%0d", round), 20, 20, 20));

    // Slow W beats, then reset once some D bursts have started
    wait_d_write(0, writes_before, 2 + round, 300_000, seen);
    abx_tb_report::check(seen, "no D write before the reset");
    u_mem.cfg.w_backpressure = 85;
    wait_cycles(3 + round * 5);
    qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
    begin
      int open = 0;
      foreach (u_mem.log.writes[i])
      if (u_mem.log.writes[i].user == 0 && !u_mem.log.writes[i].w_done) open++;
      $display("[%0t] round %0d: queue reset with %0d writes of the queue open", $time, round,
               open);
    end
    wait_cycles(200);
    u_mem.cfg.w_backpressure = 0;
    wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 100_000);
    if (!value[4]) return;
    abx_tb_report::check(value[15:8] == 0, $sformatf("LAST_ERROR %h at RESET_DONE", value[15:8]));
    void'(collect_returns(ring, 1, returned));
    foreach (u_mem.log.writes[i])
    if (u_mem.log.writes[i].user == 0 && !u_mem.log.writes[i].b_done)
      abx_tb_report::error(
          $sformatf("write %h of queue 0 unanswered at RESET_DONE", u_mem.log.writes[i].addr));
    monitor.update();
    $display("[%0t] round %0d: %0d jobs returned", $time, round, returned.size());
    returned.delete();
  end
  resetup(0, 8);
  post_and_ring(0, gemm_job("store_after", 19, 70, 9));
  finish_rings(300_000);
endtask

// Doorbells and enables during a queue reset are dropped
task automatic test_top_doorbell_during_reset();
  abx_ring_drv ring;
  abx_job returned[$];
  bit [31:0] value;
  longint unsigned done_cycle;
  bit seen;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  u_mem.cfg.read_latency_min = 100;
  u_mem.cfg.read_latency_max = 400;
  ring = rings[1];
  ring.setup(16);
  for (int i = 0; i < 3; i++) begin
    abx_job job = gemm_job($sformatf("doorbell_reset_%0d", i), 20, 20, 70);
    ring.build(job, 1, i % 2);
    ring.post(job);
  end
  ring.notify(1);
  wait_operand_read(1, 0, 100_000, seen);

  // Reset, then post more work and write doorbells and enables while it runs
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  begin
    abx_job job = gemm_job("posted_during_reset", 3, 3, 3);
    ring.build(job);
    ring.post(job);
  end
  axil.max_valid_delay = 0;
  axil.max_ready_delay = 0;
  for (int i = 0; i < 4; i++) begin
    qwrite(1, ABX_Q_DOORBELL, 1);
    qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  end
  qread(1, ABX_Q_STATUS, value);
  abx_tb_report::check(value[3] && !value[0], $sformatf(
                       "enable during the reset: STATUS %h (reads still outstanding %0d)",
                       value,
                       u_mem.outstanding_reads()
                       ));
  do begin
    qwrite(1, ABX_Q_DOORBELL, 1);
    qread(1, ABX_Q_STATUS, value);
  end while (value[3]);
  done_cycle = cycle;
  axil.max_valid_delay = 3;
  axil.max_ready_delay = 3;
  $display("[%0t] reset over with STATUS %h", $time, value);
  abx_tb_report::check(value[15:0] == 16'(ABX_Q_STATUS_RESET_DONE), $sformatf(
                       "STATUS after the reset %h (LAST_ERROR must be clear)", value));
  wait_cycles(2000);
  abx_tb_report::check(
      ring_traffic_since(1, done_cycle) == 0, $sformatf(
      "%0d transactions after a reset with dropped doorbells", ring_traffic_since(1, done_cycle)));

  // Returns of the reset, without the job posted during it, then a clean start
  void'(collect_returns(ring, 1, returned));
  $display("[%0t] %0d jobs returned by the reset", $time, returned.size());
  foreach (returned[i])
    abx_tb_report::check(returned[i].name != "posted_during_reset",
                         "a job posted during the reset was accepted");
  resetup(1, 16);
  post_and_ring(1, gemm_job("after_doorbell_reset", 8, 8, 8));
  finish_rings(300_000);
endtask

// Block and memory reset together in mid-traffic, then a clean restart
task automatic test_top_reset_mid_traffic();
  bit [31:0] value;
  int unsigned queues[$];
  for (int round = 0; round < 2; round++) begin
    rebuild_env();
    u_mem.cfg.stress(10);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rings[q].setup(8);
      for (int i = 0; i < 3; i++) begin
        abx_job job = gemm_job($sformatf("traffic_r%0d_q%0d_%0d", round, q, i), 20 + 5 * i, 24, 50);
        rings[q].build(job, 1 + i % 2, i == 2);
        rings[q].post(job);
      end
      rings[q].notify(1);
    end
    wait_cycles(1500 + $urandom % 3000);
    $display("[%0t] block and memory reset with %0d reads and %0d writes outstanding", $time,
             u_mem.outstanding_reads(), u_mem.outstanding_writes());
    reset_all(4 + $urandom % 8);

    // Registers are back at their reset values, every queue disabled
    rebuild_env();
    axil.read32(16'(ABX_STATUS), value);
    abx_tb_report::check((value & 32'(ABX_STATUS_IDLE)) != 0, $sformatf(
                         "STATUS after reset %h", value));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qread(q, ABX_Q_STATUS, value);
      abx_tb_report::check(value == 0, $sformatf("queue %0d STATUS %h after reset", q, value));
      qread(q, ABX_Q_LAST_AVAIL, value);
      abx_tb_report::check(value == 0, $sformatf("queue %0d LAST_AVAIL %0d after reset", q, value));
      qread(q, ABX_Q_DESC_LO, value);
      abx_tb_report::check(value == 0, $sformatf("queue %0d DESC_LO %h after reset", q, value));
    end
    axil.read32(16'(ABX_ERR_INFO), value);
    abx_tb_report::check(value == 0, $sformatf("ERR_INFO %h after reset", value));
    wait_cycles(500);
    abx_tb_report::check(u_mem.log.writes.size() == 0 && u_mem.log.reads.size() == 0, $sformatf(
                         "%0d writes and %0d reads with every queue disabled",
                         u_mem.log.writes.size(),
                         u_mem.log.reads.size()
                         ));

    // New work runs from scratch
    for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(8);
    queues = '{0, 1, 2, 3};
    smoke_jobs(queues, $sformatf("after_reset_%0d", round));
    finish_rings(300_000);
    abx_tb_report::check(scoreboard.checked == 4, $sformatf(
                         "%0d of 4 jobs checked after reset", scoreboard.checked));
  end
endtask

// True when a read touches any queue's avail ring
function automatic bit reads_avail(abx_axi_rlog read);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    abx_queue_geom geom = rings[q].geom;
    if (geom.size != 0 && read.first_byte() < geom.avail_base + geom.avail_bytes() &&
        read.last_byte() >= geom.avail_base)
      return 1;
  end
  return 0;
endfunction

// Quiesce to idle with doorbells latched, resume, quiesce again and reset the block alone
task automatic test_top_reset_after_quiesce();
  bit [31:0] value;
  bit [31:0] accepted[NUM_QUEUES];
  int unsigned queues[$];
  longint unsigned quiet_from;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    rings[q].setup(16);
    for (int i = 0; i < 6; i++) begin
      abx_job job = gemm_job($sformatf("quiesce_q%0d_%0d", q, i), 10 + 3 * i, 20, 40);
      rings[q].build(job, 1, i % 2);
      rings[q].post(job);
    end
    rings[q].notify(1);
  end
  wait_cycles(2000);
  axil.write32(16'(ABX_CTRL), ABX_CTRL_QUIESCE);
  quiet_from = cycle;
  wait_block_idle("quiesce", 500_000);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    bit [31:0] used;
    void'(rings[q].collect());
    qread(q, ABX_Q_LAST_AVAIL, accepted[q]);
    qread(q, ABX_Q_USED_IDX, used);
    abx_tb_report::check(accepted[q] == used && rings[q].completed == used, $sformatf(
                         "queue %0d idle with LAST_AVAIL %0d USED_IDX %0d, %0d returned",
                         q,
                         accepted[q],
                         used,
                         rings[q].completed
                         ));
  end

  // A doorbell is latched, and nothing reads an avail ring until quiesce clears
  post_and_ring(0, gemm_job("quiesce_latched", 6, 6, 6));
  rings[0].notify(1);
  wait_cycles(1500);
  foreach (u_mem.log.reads[i]) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.ar_cycle > quiet_from && reads_avail(read))
      abx_tb_report::error(
          $sformatf("avail ring read %h at cycle %0d while quiesced", read.addr, read.ar_cycle));
  end
  axil.write32(16'(ABX_CTRL), 0);
  finish_rings(1_000_000);
  abx_tb_report::check(scoreboard.checked == 6 * NUM_QUEUES + 1, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, 6 * NUM_QUEUES + 1));

  // Quiesce again with work running, then reset the block alone
  for (int q = 0; q < NUM_QUEUES; q++)
    post_and_ring(q, gemm_job($sformatf("quiesce_again_%0d", q), 24, 30, 70));
  wait_cycles(300);
  axil.write32(16'(ABX_CTRL), ABX_CTRL_QUIESCE);
  wait_block_idle("second quiesce", 500_000);
  monitor.update();
  abx_tb_report::check(u_mem.outstanding_reads() == 0 && u_mem.outstanding_writes() == 0,
                       "memory transactions outstanding at STATUS.IDLE");
  rst_n <= 1'b0;
  wait_cycles(5);
  rst_n <= 1'b1;
  wait_cycles(1);
  rebuild_env();
  axil.read32(16'(ABX_STRAY_RESPONSE), value);
  abx_tb_report::check(value == 0, $sformatf("STRAY_RESPONSE %0d after a quiesced reset", value));
  axil.read32(16'(ABX_CTRL), value);
  abx_tb_report::check(value == 0, $sformatf("CTRL %h after reset", value));
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(8);
  for (int q = 0; q < NUM_QUEUES; q++) queues.push_back(q);
  smoke_jobs(queues, "after_quiesce");
  finish_rings(300_000);
  abx_tb_report::check(scoreboard.checked == NUM_QUEUES, $sformatf(
                       "%0d of %0d jobs checked after the reset", scoreboard.checked, NUM_QUEUES));
endtask

// Block reset alone while reads are outstanding: late responses are dropped and counted
task automatic test_top_reset_block_alone();
  bit [31:0] value;
  log_entry_t entries[$];
  longint unsigned beats_before;
  longint unsigned stray;
  int unsigned queues[$];
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 300;
  u_mem.cfg.read_latency_max = 600;
  for (int q = 0; q < 2; q++) begin
    rings[q].setup(8);
    post_and_ring(q, gemm_job($sformatf("alone_%0d", q), 40, 40, 100));
  end

  // Reset when operand reads are in flight and no write is open
  begin
    longint unsigned start = cycle;
    while (!(u_mem.outstanding_reads() > 4 && u_mem.outstanding_writes() == 0 &&
             u_mem.w_wait.size() == 0 && u_mem.w_early.size() == 0)) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        abx_tb_report::error("no moment with reads outstanding and no write open");
        return;
      end
    end
  end
  $display("[%0t] block reset alone with %0d reads outstanding", $time, u_mem.outstanding_reads());
  rst_n <= 1'b0;
  @(posedge clk);
  @(negedge clk);
  beats_before = u_mem.stats.r_beats + u_mem.stats.b_count;
  wait_cycles(4);
  rst_n <= 1'b1;
  wait_cycles(1);
  rebuild_env();

  // Every late beat is dropped, counted and logged
  wait_cycles(800);
  begin
    longint unsigned start = cycle;
    while (u_mem.outstanding_reads() != 0 || u_mem.outstanding_writes() != 0) begin
      wait_cycles(10);
      if (cycle - start > 100_000) break;
    end
  end
  stray = u_mem.stats.r_beats + u_mem.stats.b_count - beats_before;
  axil.read32(16'(ABX_STRAY_RESPONSE), value);
  $display("[%0t] %0d late beats, STRAY_RESPONSE %0d", $time, stray, value);
  abx_tb_report::check(u_mem.outstanding_reads() == 0, "late read responses never taken");
  abx_tb_report::check(value == stray, $sformatf(
                       "STRAY_RESPONSE %0d for %0d late beats", value, stray));
  read_error_log(entries);
  axil.read32(16'(ABX_ERR_OVERFLOW), value);
  abx_tb_report::check(
      entries.size() + value == stray && entries.size() == (stray < 16 ? stray : 16), $sformatf(
      "%0d log entries and overflow %0d for %0d late beats", entries.size(), value, stray));
  foreach (entries[i])
    abx_tb_report::check(
        entries[i].code == ABX_LOG_STRAY_RESPONSE && entries[i].queue == 0 &&
                       entries[i].head[4] == 0,
        $sformatf(
        "log entry %0d: code %h queue %0d head %h",
        i,
        entries[i].code,
        entries[i].queue,
        entries[i].head
        ));

  // The block starts again cleanly
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(8);
  queues = '{0, 1};
  smoke_jobs(queues, "after_alone");
  finish_rings(300_000);
endtask

// A register write, a read and a doorbell in the first cycle after reset
task automatic test_top_access_first_cycle_after_reset();
  bit [31:0] value;
  bit [1:0] write_resp;
  bit [1:0] read_resp;
  longint unsigned reads_before;
  int unsigned queues[$];
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int round = 0; round < 3; round++) begin
    // Traffic before the reset, except in the first round
    if (round > 0) begin
      for (int q = 0; q < 2; q++) begin
        rings[q].setup(8);
        post_and_ring(q, gemm_job($sformatf("first_cycle_%0d_%0d", round, q), 30, 20, 60));
      end
      wait_cycles(800);
    end
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    wait_cycles(6);
    reads_before = u_mem.stats.ar_count;
    axil.max_valid_delay = 0;
    axil.max_ready_delay = 0;
    fork
      begin
        rst_n <= 1'b1;
        mem_rst_n <= 1'b1;
      end
      case (round)
        0: axil.write(qaddr(0, ABX_Q_IRQ_TIMER), 32'h1234_5678, write_resp);
        1: axil.write(qaddr(1, ABX_Q_DOORBELL), 32'h1, write_resp);
        default: axil.write(qaddr(2, ABX_Q_DESC_LO), 32'hABC0, write_resp);
      endcase
      axil.read(16'(ABX_ID), value, read_resp);
    join
    axil.max_valid_delay = 3;
    axil.max_ready_delay = 3;
    rebuild_env();
    abx_tb_report::check(
        write_resp == ABX_AXI_OKAY && read_resp == ABX_AXI_OKAY && value == 32'(ABX_ID_MAGIC),
        $sformatf(
        "round %0d: first-cycle write resp %0d, read %h resp %0d",
        round,
        write_resp,
        value,
        read_resp
        ));
    case (round)
      0: begin
        qread(0, ABX_Q_IRQ_TIMER, value);
        abx_tb_report::check(value == 32'h1234_5678, $sformatf("IRQ_TIMER reads %h", value));
      end
      1: begin
        wait_cycles(500);
        abx_tb_report::check(u_mem.stats.ar_count == reads_before,
                             "a doorbell to a queue disabled by the reset polled");
      end
      default: begin
        qread(2, ABX_Q_DESC_LO, value);
        abx_tb_report::check(value == 32'hABC0, $sformatf("DESC_LO reads %h", value));
      end
    endcase
    $display("[%0t] round %0d: first-cycle accesses served", $time, round);
  end
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(8);
  queues = '{0, 1, 2, 3};
  smoke_jobs(queues, "after_first_cycle");
  finish_rings(300_000);
endtask

// Cycle budget: measure the job's span, then run it with budgets below and above
task automatic test_top_budget_expiry();
  abx_ring_drv ring;
  abx_job job;
  abx_job returned[$];
  longint unsigned span[3];
  longint unsigned first_ar[3];
  int unsigned budget[3];
  build_env();
  dut_memory();
  u_mem.cfg.set_fixed_latency(60);
  u_mem.cfg.write_latency_min = 20;
  u_mem.cfg.write_latency_max = 20;
  u_mem.cfg.reorder = 0;
  ring = rings[0];
  ring.setup(8);
  ring.honor_no_notify = 0;
  budget = '{0, 0, 0};
  for (int run = 0; run < 3; run++) begin
    int unsigned reads_from = u_mem.log.reads.size();
    int unsigned writes_from = u_mem.log.writes.size();
    longint unsigned last_b = 0;
    longint unsigned last_address = 0;
    job = gemm_job(
        $sformatf(
            "budget_%0d", run
        ),
        3 * abx_cfg_pkg::ARRAY_ROWS,
        2 * abx_cfg_pkg::ARRAY_COLS,
        2 * abx_cfg_pkg::K_STEP
    );
    job.cmd.budget = budget[run];
    void'($urandom(seed + 77));
    place_operands(job);
    ring.build(job);
    ring.post(job);
    ring.notify(1);
    drain_returns(ring, 0, returned, 100_000, ABX_ST_BUDGET);
    if (ring.pending.size() != 0) begin
      abx_tb_report::error(
          $sformatf(
          "run %0d with budget %0d: the job did not return, %s", run, budget[run], mem_state()));
      return;
    end
    wait_block_idle("budget run");

    // Span from the first operand AR to the last D write's B
    first_ar[run] = 0;
    for (int unsigned i = reads_from; i < u_mem.log.reads.size(); i++) begin
      abx_axi_rlog read = u_mem.log.reads[i];
      if (read.id == NUM_QUEUES && (first_ar[run] == 0 || read.ar_cycle < first_ar[run]))
        first_ar[run] = read.ar_cycle;
      if (read.id == NUM_QUEUES && read.ar_cycle > last_address) last_address = read.ar_cycle;
    end
    for (int unsigned i = writes_from; i < u_mem.log.writes.size(); i++) begin
      abx_axi_wlog write = u_mem.log.writes[i];
      if (write.id == NUM_QUEUES && write.b_cycle > last_b) last_b = write.b_cycle;
      if (write.id == NUM_QUEUES && write.aw_cycle > last_address) last_address = write.aw_cycle;
    end
    span[run] = last_b - first_ar[run];
    $display("[%0t] run %0d budget %0d: code %h, cycles used %0d, span %0d", $time, run,
             budget[run], job.status[0], {
             job.status[7], job.status[6], job.status[5], job.status[4]}, span[run]);
    if (run == 0) begin
      // The next runs get a budget well below and just above the span
      budget[1] = int'(span[0] / 512);
      budget[2] = int'((span[0] + 24) / 256) + 1;
      if (budget[1] == 0) budget[1] = 1;
    end
    if (run == 1) begin
      bit [31:0] used = {job.status[7], job.status[6], job.status[5], job.status[4]};
      abx_tb_report::check(job.status[0] == ABX_ST_BUDGET && used == budget[1], $sformatf(
                           "budget %0d of a %0d-cycle job: code %h, cycles used %0d",
                           budget[1],
                           span[0],
                           job.status[0],
                           used
                           ));
      abx_tb_report::check(job.used_len == 16, $sformatf("BUDGET job used len %0d", job.used_len));
      abx_tb_report::check(last_address <= first_ar[1] + 256 * budget[1] + 16 + 16, $sformatf(
                           "address at cycle %0d, budget ends by %0d",
                           last_address,
                           first_ar[1] + 256 * budget[1] + 16
                           ));
    end
    if (run == 2) begin
      bit [31:0] used = {job.status[7], job.status[6], job.status[5], job.status[4]};
      abx_tb_report::check(
          job.status[0] == ABX_ST_OK, $sformatf(
          "budget %0d over a %0d-cycle span gave code %h", budget[2], span[0], job.status[0]));
      abx_tb_report::check(used >= span[2] / 256 && used <= (span[2] + 24) / 256, $sformatf(
                           "cycles used %0d for a span of %0d", used, span[2]));
      abx_tb_report::check(span[2] + 64 >= span[0] && span[2] <= span[0] + 64, $sformatf(
                           "spans %0d and %0d differ in identical runs", span[0], span[2]));
    end
  end
  finish_rings(100_000);
endtask

// A first load stalled in memory is timed out by the budget, and the queue goes on
task automatic test_top_budget_stalled_load();
  abx_ring_drv ring;
  abx_job job;
  abx_job returned[$];
  int unsigned reads_from;
  longint unsigned first_ar;
  longint unsigned last_ar;
  bit [31:0] used;
  int unsigned budget = 4;
  build_env();
  dut_memory();
  u_mem.cfg.reorder = 0;
  ring = rings[0];
  ring.setup(8);
  ring.honor_no_notify = 0;

  // Post a job whose reads answer long after its budget has run out
  u_mem.cfg.set_fixed_latency(4000);
  reads_from = u_mem.log.reads.size();
  job = gemm_job("stalled_load", 2 * abx_cfg_pkg::ARRAY_ROWS, abx_cfg_pkg::ARRAY_COLS,
                 abx_cfg_pkg::K_STEP);
  job.cmd.budget = budget;
  place_operands(job);
  ring.build(job);
  ring.post(job);
  ring.notify(1);
  drain_returns(ring, 0, returned, 200_000, ABX_ST_BUDGET);
  if (ring.pending.size() != 0) begin
    abx_tb_report::error($sformatf("the stalled job did not return, %s", mem_state()));
    return;
  end
  wait_block_idle("stalled load");

  // Check the status, the cycles charged and that no read was issued after the budget
  used = {job.status[7], job.status[6], job.status[5], job.status[4]};
  abx_tb_report::check(job.status[0] == ABX_ST_BUDGET && used == budget, $sformatf(
                       "stalled first load with budget %0d: code %h, cycles used %0d",
                       budget,
                       job.status[0],
                       used
                       ));
  first_ar = 0;
  last_ar = 0;
  for (int unsigned i = reads_from; i < u_mem.log.reads.size(); i++) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.id != NUM_QUEUES) continue;
    if (first_ar == 0 || read.ar_cycle < first_ar) first_ar = read.ar_cycle;
    if (read.ar_cycle > last_ar) last_ar = read.ar_cycle;
  end
  abx_tb_report::check(first_ar != 0, "the stalled job issued no operand read");
  abx_tb_report::check(last_ar <= first_ar + 256 * budget + 32, $sformatf(
                       "operand read at cycle %0d, budget from cycle %0d ends by %0d",
                       last_ar,
                       first_ar,
                       first_ar + 256 * budget + 32
                       ));

  // Post a job without a budget at normal latency: it must finish bit-exact
  u_mem.cfg.set_fixed_latency(60);
  job = gemm_job("after_stall", abx_cfg_pkg::ARRAY_ROWS, abx_cfg_pkg::ARRAY_COLS, 40);
  place_operands(job);
  ring.build(job);
  ring.post(job);
  ring.notify(1);
  drain_returns(ring, 0, returned, 200_000);
  abx_tb_report::check(ring.pending.size() == 0 && job.status[0] == ABX_ST_OK, $sformatf(
                       "job after the stalled one: code %h", job.status[0]));
  finish_rings(100_000);
endtask

// Queue reset while a slow avail.idx read is out: done only after it returns, and never reused
task automatic test_top_queue_reset_stale_read();
  abx_ring_drv ring;
  abx_job returned[$];
  abx_job job;
  bit [31:0] value;
  longint unsigned posted_at;
  longint unsigned reset_at;
  longint unsigned done_at;
  bit seen = 0;
  build_env();
  dut_memory();
  u_mem.cfg.set_fixed_latency(600);
  ring = rings[0];
  ring.setup(8);
  wait_cycles(2000);

  // A doorbell whose avail.idx read is slow, then the reset
  job = gemm_job("stale_first", 5, 5, 5);
  ring.build(job);
  ring.post(job);
  posted_at = cycle;
  ring.notify(1);
  while (!seen && cycle - posted_at < 5000) begin
    foreach (u_mem.log.reads[i])
    if (u_mem.log.reads[i].ar_cycle >= posted_at && u_mem.log.reads[i].id == 0 &&
        u_mem.log.reads[i].first_byte() <= ring.geom.avail_idx_addr() &&
        u_mem.log.reads[i].last_byte() >= ring.geom.avail_idx_addr() + 1)
      seen = 1;
    if (!seen) @(posedge clk);
  end
  abx_tb_report::check(seen, "no avail.idx read after the doorbell");
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  reset_at = cycle;
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 50_000);
  done_at = cycle;
  if (!value[4]) return;
  $display("[%0t] reset written at cycle %0d, done seen at %0d", $time, reset_at, done_at);

  // Every read of the queue issued before the reset was answered before RESET_DONE
  foreach (u_mem.log.reads[i]) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.user == 0 && read.ar_cycle < reset_at && (!read.done || read.last_r_cycle > done_at))
      abx_tb_report::error($sformatf(
                           "read %h of cycle %0d answered at %0d, after RESET_DONE at %0d",
                           read.addr,
                           read.ar_cycle,
                           read.last_r_cycle,
                           done_at
                           ));
  end
  void'(collect_returns(ring, 1, returned));
  $display("[%0t] %0d jobs returned by the reset", $time, returned.size());

  // Same rings, cleared as the specification asks, then enabled again
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 40;
  monitor.update();
  ring.mem.write16(ring.geom.avail_idx_addr(), 0);
  ring.mem.write16(ring.geom.used_flags_addr(), 0);
  ring.mem.write16(ring.geom.used_idx_addr(), 0);
  ring.avail_idx = 0;
  ring.used_seen = 0;
  ring.posted = 0;
  ring.completed = 0;
  ring.pending.delete();
  foreach (ring.desc_busy[i]) ring.desc_busy[i] = 0;
  ring.desc_free = ring.geom.size;
  scoreboard.queue_setup(ring.geom);
  monitor.queue_setup(ring.geom);
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  wait_cycles(3000);
  abx_tb_report::check(
      ring.mem.read16(ring.geom.used_idx_addr()) == 0, $sformatf(
      "used.idx %0d after re-enabling an empty ring", ring.mem.read16(ring.geom.used_idx_addr())));
  qread(0, ABX_Q_LAST_AVAIL, value);
  abx_tb_report::check(value == 0, $sformatf("LAST_AVAIL %0d after re-enabling an empty ring", value
                       ));
  job = gemm_job("stale_second", 6, 7, 8);
  post_and_ring(0, job);
  finish_rings(100_000);
endtask
