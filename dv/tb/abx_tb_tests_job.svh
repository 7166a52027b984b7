// End-to-end job tests

// Wait for every queue to return its jobs, then run the ring checks
task automatic finish_rings(longint unsigned timeout = 1_000_000);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    if (rings[q].posted != 0) rings[q].drain(timeout);
  end
  wait_cycles(200);
  monitor.final_check();
endtask

task automatic test_top_int8_smoke();
  abx_job job;
  build_env();
  dut_memory();
  rings[0].setup(16);

  job = new("int8_smoke");
  job.cmd.m = 8;
  job.cmd.n = 8;
  job.cmd.k = 16;
  job.cmd.in_format = ABX_IN_INT8;
  job.cmd.out_format = ABX_OUT_INT32;
  rings[0].build(job);
  rings[0].post(job);
  rings[0].notify();
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == 1, "the job was not checked");
endtask

// Several chain shapes on two queues under memory stress
task automatic test_top_ring_basic();
  abx_job job;
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(8);
  rings[1].setup(32);

  for (int i = 0; i < 6; i++) begin
    int unsigned q = i % 2;
    job = new($sformatf("ring_basic_%0d", i));
    job.cmd.m = 1 + $urandom % 20;
    job.cmd.n = 1 + $urandom % 20;
    job.cmd.k = 1 + $urandom % 70;
    job.cmd.in_format = ABX_IN_INT8;
    if (i % 3 == 1) begin
      job.cmd.out_format   = ABX_OUT_INT8;
      job.cmd.scale_enable = 1;
      job.cmd.bias_enable  = 1;
      job.cmd.activation   = ABX_ACT_RELU;
    end
    if (i % 3 == 2) job.cmd.ldd = job.cmd.n + 3;
    rings[q].build(job, (i % 3 == 2) ? 3 : 1, i % 2 == 1);
    rings[q].post_when_free(job);
    rings[q].notify();
    posted++;
    wait_cycles($urandom % 300);
  end
  finish_rings(500_000);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));
  $display("[%0t] doorbells rung %0d, suppressed by NO_NOTIFY %0d", $time,
           rings[0].doorbells + rings[1].doorbells,
           rings[0].doorbells_skipped + rings[1].doorbells_skipped);
endtask

// Enough short failing jobs to carry avail.idx and used.idx past 65,535
task automatic test_top_used_idx_wrap();
  localparam int unsigned JOBS = 65_600;
  localparam int unsigned SIZE = 64;
  longint unsigned last_progress;
  int unsigned returned = 0;
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 8;
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 8;
  watchdog_limit = 40_000_000;
  rings[0].setup(SIZE);
  rings[0].verbose = 0;
  last_progress = cycle;

  while (rings[0].completed < JOBS) begin
    // Keep the ring full with jobs that fail their field check
    while (rings[0].posted < JOBS && rings[0].pending.size() < SIZE &&
           rings[0].desc_free >= 3) begin
      abx_job job = new("wrap");
      job.cmd.m = 0;
      job.cmd.n = 1;
      job.cmd.k = 1;
      job.cmd.a_addr = 64'h100;
      job.cmd.b_addr = 64'h100;
      rings[0].build(job);
      rings[0].post(job);
    end
    rings[0].notify();
    wait_cycles(64);
    if (rings[0].collect() != 0) last_progress = cycle;
    if (rings[0].completed / 8192 != returned / 8192)
      $display(
          "[%0t] %0d jobs returned, used.idx %0d", $time, rings[0].completed, rings[0].used_seen
      );
    returned = rings[0].completed;
    if (cycle - last_progress > 200_000) begin
      abx_tb_report::error($sformatf("no job returned for 200,000 cycles after %0d", returned));
      return;
    end
  end
  monitor.final_check();
  abx_tb_report::check(rings[0].used_seen == 16'(JOBS), $sformatf(
                       "used.idx ends at %0d", rings[0].used_seen));
endtask
