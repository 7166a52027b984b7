// Performance tests

// Targets of the requirements
localparam int unsigned PERF_UTIL_PERCENT = 85;
localparam int unsigned PERF_GAP_CYCLES = 200;
localparam int unsigned PERF_READ_LATENCY = 250;
localparam int unsigned PERF_BACKPRESSURE = 10;

// Operand span at the ports: first operand AR valid to last D write B handshake
bit perf_armed = 1'b0;
longint unsigned perf_first_ar;
longint unsigned perf_last_b;

always @(posedge clk) begin
  if (perf_armed) begin
    if (dut_arvalid && dut_arid >= ID_W'(NUM_QUEUES) && perf_first_ar == 0) perf_first_ar = cycle;
    if (dut_bvalid && dut_bready && mem_bid >= ID_W'(NUM_QUEUES)) perf_last_b = cycle;
  end
end

function automatic void perf_arm();
  perf_first_ar = 0;
  perf_last_b = 0;
  perf_armed = 1'b1;
endfunction

// Stop watching and return the span in cycles
function automatic longint unsigned perf_span(string what);
  perf_armed = 1'b0;
  if (perf_first_ar == 0 || perf_last_b <= perf_first_ar) begin
    abx_tb_report::error($sformatf("%s: no operand read or D write response seen", what));
    return 0;
  end
  return perf_last_b - perf_first_ar;
endfunction

// Memory as the targets state it: fixed read latency and random ready backpressure
function automatic void perf_memory();
  u_mem.cfg.set_fixed_latency(PERF_READ_LATENCY);
  u_mem.cfg.set_backpressure(PERF_BACKPRESSURE);
endfunction

function automatic longint unsigned perf_mac_cycles(abx_cmd cmd);
  return longint'(cmd.m) * cmd.n * cmd.k / (abx_cfg_pkg::ARRAY_ROWS * abx_cfg_pkg::ARRAY_COLS);
endfunction

// Post jobs on queue 0 together, ring once and return their span
task automatic perf_run(abx_job jobs[$], string what, output longint unsigned span);
  // Let the scratchpad clear after reset end before the clock starts
  wait_cycles(5000);
  perf_arm();
  foreach (jobs[i]) rings[0].post(jobs[i]);
  rings[0].notify(1);
  rings[0].drain(4_000_000, 64);
  span = perf_span(what);
endtask

// INT8 GEMM of 512 x 512 x 1024 in one orientation of A and B
task automatic perf_gemm(bit a_transposed, bit b_transposed);
  string what = $sformatf("gemm A%s B%s", a_transposed ? "t" : "n", b_transposed ? "t" : "n");
  abx_job jobs[$];
  abx_job job = gemm_job(what, 512, 512, 1024);
  longint unsigned span;
  longint unsigned mac_cycles;
  longint unsigned limit;
  build_env();
  dut_memory();
  perf_memory();
  rings[0].setup(16);
  job.cmd.a_transposed = a_transposed;
  job.cmd.b_transposed = b_transposed;
  rings[0].build(job);
  jobs.push_back(job);
  perf_run(jobs, what, span);
  finish_gemm(1, 200_000);

  // Compare the span with the utilization target
  mac_cycles = perf_mac_cycles(job.cmd);
  limit = mac_cycles * 100 / PERF_UTIL_PERCENT;
  $display("[%0t] perf: %s span %0d cycles, utilization %0.2f %%, target %0d %% (%0d cycles)",
           $time, what, span, 100.0 * real'(mac_cycles) / real'(span), PERF_UTIL_PERCENT, limit);
  abx_tb_report::check(span != 0 && span <= limit, $sformatf(
                       "%s took %0d cycles, over the %0d of %0d %% utilization", what, span, limit,
                       PERF_UTIL_PERCENT));
endtask

task automatic test_top_perf_gemm_nn();
  perf_gemm(0, 0);
endtask

task automatic test_top_perf_gemm_nt();
  perf_gemm(0, 1);
endtask

task automatic test_top_perf_gemm_tn();
  perf_gemm(1, 0);
endtask

task automatic test_top_perf_gemm_tt();
  perf_gemm(1, 1);
endtask

// Two queued 256 x 256 x 256 INT8 jobs against one alone
task automatic test_top_perf_queue_gap();
  abx_job solo[$];
  abx_job pair[$];
  longint unsigned solo_span;
  longint unsigned pair_span;
  longint unsigned mac_cycles;
  longint unsigned extra;
  build_env();
  dut_memory();
  perf_memory();
  rings[0].setup(16);
  for (int i = 0; i < 3; i++) begin
    abx_job job = gemm_job($sformatf("gap_%0d", i), 256, 256, 256);
    job.cmd.a_transposed = $urandom % 2;
    job.cmd.b_transposed = $urandom % 2;
    rings[0].build(job);
    if (i == 0) solo.push_back(job);
    else pair.push_back(job);
  end

  // Run one job alone, then two queued together
  perf_run(solo, "one job", solo_span);
  wait_block_idle("after the solo job");
  perf_run(pair, "two jobs", pair_span);
  finish_gemm(3, 200_000);

  // Compare the extra span with one job's MAC cycles plus the gap target
  mac_cycles = perf_mac_cycles(pair[1].cmd);
  extra = pair_span > solo_span ? pair_span - solo_span : 0;
  $display("[%0t] perf: one job %0d cycles, two jobs %0d cycles, extra %0d, gap %0d, target %0d",
           $time, solo_span, pair_span, extra, longint'(extra) - longint'(mac_cycles),
           PERF_GAP_CYCLES);
  abx_tb_report::check(solo_span != 0 && pair_span != 0 &&
                       extra <= mac_cycles + PERF_GAP_CYCLES, $sformatf(
                       "two queued jobs took %0d cycles more than one, over %0d + %0d", extra,
                       mac_cycles, PERF_GAP_CYCLES));
endtask
