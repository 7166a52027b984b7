// Performance tests

// Targets of the requirements
localparam int unsigned PERF_UTIL_PERCENT = 85;
localparam int unsigned PERF_GAP_CYCLES = 200;
localparam int unsigned PERF_READ_LATENCY = 250;
localparam int unsigned PERF_BACKPRESSURE = 10;

// Rate above the array's peak taken as a measurement error rather than jitter
localparam real PERF_RATE_MARGIN = 0.01;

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

// Run one job alone on queue 0 from an idle block and return its span
task automatic rate_span(abx_job job, output longint unsigned span);
  wait_block_idle($sformatf("before %s", job.name));
  perf_arm();
  rings[0].post(job);
  rings[0].notify(1);
  rings[0].drain(4_000_000, 16);
  span = perf_span(job.name);
endtask

// Products per array cycle of one input format in each orientation of A and B.
// Two jobs of two K steps differ only in the length of their second step, so
// the first load, post-processing and the store should cancel out. No register
// counts array or MAC cycles, so the extra span also holds any load time of the
// longer step that its compute does not hide, and the shorter job can hold
// waits that the longer one overlaps. A rate above the array's peak shows the
// latter and fails, because the span difference is then not array time. Each
// pass of the shorter step must still take at least 32 cycles at the figure, or
// it is padded and the rate not measured.
task automatic rate_test(int unsigned in_format);
  string format = format_name(in_format);
  bit four_bit = in_format == ABX_IN_INT4 || in_format == ABX_IN_MXFP4;
  int unsigned size_m = abx_cfg_pkg::SUPER_M / 2;
  int unsigned size_n = abx_cfg_pkg::SUPER_N / 2;
  int unsigned k_values[2] = '{abx_cfg_pkg::K_STEP + abx_cfg_pkg::K_STEP / 2,
                               2 * abx_cfg_pkg::K_STEP};
  int unsigned out_format = in_format == ABX_IN_INT8 || in_format == ABX_IN_INT4 ?
      ABX_OUT_INT32 : ABX_OUT_FP32;
  bit [31:0] build0;
  real figure;
  int unsigned posted = 0;
  int unsigned slow = 0;
  int unsigned unmeasured = 0;
  void'($value$plusargs("RATE_K0=%d", k_values[0]));
  void'($value$plusargs("RATE_K1=%d", k_values[1]));
  if (!format_supported(in_format)) begin
    abx_tb_report::error($sformatf("test needs a build with %s", format));
    return;
  end
  if (k_values[1] <= k_values[0] || (k_values[1] - k_values[0]) / (four_bit ? 2 : 1) < 32) begin
    abx_tb_report::error($sformatf("the K step of the %s build is too short to measure %s",
                                   BUILD_NAME, format));
    return;
  end
  void'($value$plusargs("RATE_M=%d", size_m));
  void'($value$plusargs("RATE_N=%d", size_n));
  build_env();
  dut_memory();
  u_mem.cfg.set_fixed_latency(PERF_READ_LATENCY);
  u_mem.cfg.set_backpressure(0);
  rings[0].setup(16);
  rings[0].verbose = 0;
  wait_spad_ready();

  // Take the array size from BUILD0, four-bit formats doubling it
  axil.read32(16'(ABX_BUILD0), build0);
  figure = real'(build0[7:0]) * real'(build0[15:8]) * (four_bit ? 2.0 : 1.0);
  $display("[%0t] %s rate on %0d x %0d jobs, K %0d and %0d, figure %0.0f products a cycle",
           $time, format, size_m, size_n, k_values[0], k_values[1], figure);

  for (int t = 0; t < 4; t++) begin
    string orientation = $sformatf("A%s B%s", t[0] ? "t" : "n", t[1] ? "t" : "n");
    longint unsigned span[2];
    longint unsigned extra;
    real rate;
    foreach (k_values[i]) begin
      abx_job job = gemm_job($sformatf("rate_%s_t%0d_k%0d", format, t, k_values[i]), size_m,
                             size_n, k_values[i], in_format, out_format);
      job.cmd.a_transposed = t[0];
      job.cmd.b_transposed = t[1];
      place_operands(job, 0, 0);
      rings[0].build(job);
      rate_span(job, span[i]);
      posted++;
    end

    // Compare the products of the extra K over their cycles with the figure
    extra = span[1] > span[0] ? span[1] - span[0] : 0;
    rate = extra == 0 ? 0.0 :
        real'(size_m) * real'(size_n) * real'(k_values[1] - k_values[0]) / real'(extra);
    $display("[%0t] perf: %s %s spans %0d and %0d cycles, %0.1f products a cycle, figure %0.0f",
             $time, format, orientation, span[0], span[1], rate, figure);
    if (rate < figure) slow++;
    if (rate > figure * (1.0 + PERF_RATE_MARGIN)) unmeasured++;
    abx_tb_report::check(rate >= figure, $sformatf(
                         "%s %s runs %0.1f products a cycle, below the figure of %0.0f", format,
                         orientation, rate, figure));
    abx_tb_report::check(rate <= figure * (1.0 + PERF_RATE_MARGIN), $sformatf(
                         "%s %s shows %0.1f products a cycle, above the peak of %0.0f %s", format,
                         orientation, rate, figure, "(span difference not array time)"));
  end
  $display("[%0t] %0d of 4 orientations below the figure, %0d above the peak", $time, slow,
           unmeasured);
  finish_gemm(posted);
endtask

task automatic test_top_rate_int8();
  rate_test(ABX_IN_INT8);
endtask

task automatic test_top_rate_int4();
  rate_test(ABX_IN_INT4);
endtask

task automatic test_top_rate_e4m3();
  rate_test(ABX_IN_E4M3);
endtask

task automatic test_top_rate_mxfp4();
  rate_test(ABX_IN_MXFP4);
endtask
