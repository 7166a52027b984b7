// Performance tests

// Targets of the requirements
localparam int unsigned PERF_UTIL_PERCENT = 85;
localparam int unsigned PERF_GAP_CYCLES = 200;
localparam int unsigned PERF_READ_LATENCY = 250;
localparam int unsigned PERF_BACKPRESSURE = 10;

// Share of a job's busy array cycles that the rate tests leave to late lines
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

// Array cycles of a job at one K a cycle, or one K pair in the four-bit formats
function automatic longint unsigned perf_mac_cycles(abx_cmd cmd);
  longint unsigned peak = abx_cfg_pkg::ARRAY_ROWS * abx_cfg_pkg::ARRAY_COLS;
  if (cmd.element_bits() == 4) peak *= 2;
  return longint'(cmd.m) * cmd.n * cmd.k / peak;
endfunction

// Input format named by the FORMAT plusarg, INT8 when absent
function automatic int unsigned perf_format();
  string name = "int8";
  void'($value$plusargs("FORMAT=%s", name));
  case (name)
    "int8": return ABX_IN_INT8;
    "int4": return ABX_IN_INT4;
    "e4m3": return ABX_IN_E4M3;
    "mxfp4": return ABX_IN_MXFP4;
    default: begin
      abx_tb_report::error($sformatf("FORMAT=%s, expected int8, int4, e4m3 or mxfp4", name));
      return ABX_IN_INT8;
    end
  endcase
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

// GEMM of 512 x 512 x 1024 in one orientation of A and B and the FORMAT input
// format. Utilization is the job's array cycles at the peak rate over its span.
// The requirements set a target for INT8 only, so the other formats report
// their figure and are checked for an exact D.
task automatic perf_gemm(bit a_transposed, bit b_transposed);
  int unsigned in_format = perf_format();
  string what = $sformatf("gemm %s A%s B%s", format_name(in_format), a_transposed ? "t" : "n",
                          b_transposed ? "t" : "n");
  abx_job jobs[$];
  abx_job job = gemm_job(what, 512, 512, 1024, in_format,
                         in_format == ABX_IN_INT8 || in_format == ABX_IN_INT4 ? ABX_OUT_INT32 :
                         ABX_OUT_FP32);
  longint unsigned span;
  longint unsigned mac_cycles;
  longint unsigned limit;
  if (!format_supported(in_format)) begin
    abx_tb_report::error($sformatf("test needs a build with %s", format_name(in_format)));
    return;
  end
  build_env();
  dut_memory();
  perf_memory();
  rings[0].setup(16);
  job.cmd.a_transposed = a_transposed;
  job.cmd.b_transposed = b_transposed;
  if (in_format != ABX_IN_INT8) place_operands(job, 0, 0);
  rings[0].build(job);
  jobs.push_back(job);
  perf_run(jobs, what, span);
  finish_gemm(1, 200_000);

  // Compare the span with the utilization target
  mac_cycles = perf_mac_cycles(job.cmd);
  limit = mac_cycles * 100 / PERF_UTIL_PERCENT;
  if (in_format == ABX_IN_INT8) begin
    $display("[%0t] perf: %s span %0d cycles, utilization %0.2f %%, target %0d %% (%0d cycles)",
             $time, what, span, 100.0 * real'(mac_cycles) / real'(span), PERF_UTIL_PERCENT,
             limit);
    abx_tb_report::check(span != 0 && span <= limit, $sformatf(
                         "%s took %0d cycles, over the %0d of %0d %% utilization", what, span,
                         limit, PERF_UTIL_PERCENT));
  end else begin
    $display("[%0t] perf: %s span %0d cycles, %0d ideal, utilization %0.2f %%, no target", $time,
             what, span, mac_cycles, span == 0 ? 0.0 : 100.0 * real'(mac_cycles) / real'(span));
    abx_tb_report::check(span != 0, $sformatf("%s: no span measured", what));
  end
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

// Orientation of A and B as the command block in host memory gives it
function automatic bit [1:0] perf_orientation(abx_job job);
  bit [15:0] format_word = u_mem.store.read16(job.cmd_addr + 6);
  return {format_word[3], format_word[2]};
endfunction

// Offsets within a 64-byte block of a job's A, B and first D buffer
function automatic bit [17:0] perf_placement(abx_job job);
  return {6'(job.cmd.a_addr), 6'(job.cmd.b_addr), 6'(job.d_addr[0])};
endfunction

// Two queued 256 x 256 x 256 INT8 jobs against one alone, in each orientation of A
// and B. Orientation moves the load and store tails by thousands of cycles, and an
// unaligned buffer by hundreds, so the three jobs of one measurement share their
// orientation and start every buffer on a 64-byte boundary.
task automatic test_top_perf_queue_gap();
  longint worst_gap = 0;
  string worst_orientation = "";
  int unsigned posted = 0;
  build_env();
  dut_memory();
  perf_memory();
  rings[0].setup(16);

  for (int t = 0; t < 4; t++) begin
    string orientation = $sformatf("A%s B%s", t[0] ? "t" : "n", t[1] ? "t" : "n");
    abx_job solo[$];
    abx_job pair[$];
    longint unsigned solo_span;
    longint unsigned pair_span;
    longint unsigned mac_cycles;
    longint unsigned extra;
    longint gap;
    int unsigned checked_before = scoreboard.checked;

    // Build the solo job and the pair in one orientation
    for (int i = 0; i < 3; i++) begin
      abx_job job = gemm_job($sformatf("gap_t%0d_%0d", t, i), 256, 256, 256);
      job.cmd.a_transposed = t[0];
      job.cmd.b_transposed = t[1];

      // Align the heap, so that A, B, the command block and D follow on 64-byte boundaries
      void'(u_mem.store.alloc(0, 64));
      rings[0].build(job);
      if (i == 0) solo.push_back(job);
      else pair.push_back(job);
    end
    posted += 3;

    // Check that the block reads one orientation in all three command blocks
    abx_tb_report::check(perf_orientation(solo[0]) == 2'(t), $sformatf(
                         "%s: solo job command block gives orientation %0d, expected %0d",
                         orientation, perf_orientation(solo[0]), t));
    foreach (pair[i])
      abx_tb_report::check(perf_orientation(pair[i]) == perf_orientation(solo[0]), $sformatf(
                           "%s: paired job %0d has orientation %0d, the solo job %0d",
                           orientation, i, perf_orientation(pair[i]),
                           perf_orientation(solo[0])));

    // Check that every buffer of the three jobs starts on a 64-byte boundary
    abx_tb_report::check(perf_placement(solo[0]) == 0, $sformatf(
                         "%s: solo job A, B and D offsets %0d, %0d and %0d, expected 0",
                         orientation, solo[0].cmd.a_addr % 64, solo[0].cmd.b_addr % 64,
                         solo[0].d_addr[0] % 64));
    foreach (pair[i])
      abx_tb_report::check(perf_placement(pair[i]) == 0, $sformatf(
                           "%s: paired job %0d A, B and D offsets %0d, %0d and %0d, expected 0",
                           orientation, i, pair[i].cmd.a_addr % 64, pair[i].cmd.b_addr % 64,
                           pair[i].d_addr[0] % 64));

    // Run one job alone, then two queued together
    $display("[%0t] queue gap %s: one job", $time, orientation);
    perf_run(solo, $sformatf("%s one job", orientation), solo_span);
    wait_block_idle($sformatf("after the %s solo job", orientation));
    $display("[%0t] queue gap %s: two jobs", $time, orientation);
    perf_run(pair, $sformatf("%s two jobs", orientation), pair_span);
    wait_block_idle($sformatf("after the %s pair", orientation));
    abx_tb_report::check(scoreboard.checked == checked_before + 3, $sformatf(
                         "%s: %0d of 3 jobs checked", orientation,
                         scoreboard.checked - checked_before));

    // Compare the extra span with one job's MAC cycles plus the gap target
    mac_cycles = perf_mac_cycles(pair[1].cmd);
    extra = pair_span > solo_span ? pair_span - solo_span : 0;
    gap = longint'(extra) - longint'(mac_cycles);
    $display("[%0t] perf: queue gap %s: one job %0d cycles, two jobs %0d cycles, extra %0d, gap %0d, target %0d (extra at most %0d)",
             $time, orientation, solo_span, pair_span, extra, gap, PERF_GAP_CYCLES,
             mac_cycles + PERF_GAP_CYCLES);
    abx_tb_report::check(solo_span != 0 && pair_span != 0 &&
                         extra <= mac_cycles + PERF_GAP_CYCLES, $sformatf(
                         "%s: two queued jobs took %0d cycles more than one, over %0d + %0d",
                         orientation, extra, mac_cycles, PERF_GAP_CYCLES));
    if (t == 0 || gap > worst_gap) begin
      worst_gap = gap;
      worst_orientation = orientation;
    end
  end
  $display("[%0t] perf: queue gap worst %0d cycles (%s), target %0d", $time, worst_gap,
           worst_orientation, PERF_GAP_CYCLES);
  finish_gemm(posted, 200_000);
endtask

// Read ARRAY_BUSY low word first, which copies the high word of the same count
task automatic read_array_busy(output longint unsigned count);
  bit [31:0] low;
  bit [31:0] high;
  axil.read32(16'(ABX_ARRAY_BUSY_LO), low);
  axil.read32(16'(ABX_ARRAY_BUSY_HI), high);
  count = {high, low};
endtask

// Run one job alone on queue 0 from an idle block and return the increase of
// ARRAY_BUSY across it
task automatic rate_busy(abx_job job, output longint unsigned busy);
  longint unsigned at_start;
  longint unsigned at_end;
  wait_block_idle($sformatf("before %s", job.name));
  read_array_busy(at_start);
  rings[0].post(job);
  rings[0].notify(1);
  rings[0].drain(4_000_000, 16);
  wait_block_idle($sformatf("after %s", job.name));
  read_array_busy(at_end);
  busy = at_end >= at_start ? at_end - at_start : 0;
  abx_tb_report::check(at_end >= at_start, $sformatf(
                       "%s: ARRAY_BUSY went back from %0d to %0d", job.name, at_start, at_end));
endtask

// Products per busy array cycle of one input format in each orientation of A and
// B, from the increase of ARRAY_BUSY across a job that runs alone. The feeder
// presents one K a cycle in INT8 and E4M3 and one K pair a cycle in INT4 and
// MXFP4, and leaves a bubble inside a pass only for a late line. M and N fill
// whole array tiles and K fills whole K steps, blocks and 32-cycle passes, so
// the job keeps the array busy for exactly M x N x K over the peak cycles, the
// peak being rows x columns from BUILD0, doubled in the four-bit formats.
// Criterion: the rate is at most the peak, since a higher one means busy
// cycles went uncounted, and at least 99 % of it, which leaves 1 % of the
// busy cycles to late lines. The count must also stand still while the block
// is idle.
task automatic rate_test(int unsigned in_format);
  string format = format_name(in_format);
  bit four_bit = in_format == ABX_IN_INT4 || in_format == ABX_IN_MXFP4;
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned size_m = rows * (abx_cfg_pkg::SUPER_M / 2 > rows ? abx_cfg_pkg::SUPER_M / 2 / rows : 1);
  int unsigned size_n = cols * (abx_cfg_pkg::SUPER_N / 2 > cols ? abx_cfg_pkg::SUPER_N / 2 / cols : 1);
  int unsigned size_k = 2 * abx_cfg_pkg::K_STEP;
  int unsigned out_format = in_format == ABX_IN_INT8 || in_format == ABX_IN_INT4 ?
      ABX_OUT_INT32 : ABX_OUT_FP32;
  bit [31:0] build0;
  real peak;
  longint unsigned idle_before;
  longint unsigned idle_after;
  int unsigned posted = 0;
  int unsigned slow = 0;
  int unsigned above = 0;
  if (!format_supported(in_format)) begin
    abx_tb_report::error($sformatf("test needs a build with %s", format));
    return;
  end
  if (abx_cfg_pkg::K_STEP % 64 != 0) begin
    abx_tb_report::error($sformatf("the K step of %0d of the %s build does not fill 32-cycle passes",
                                   abx_cfg_pkg::K_STEP, BUILD_NAME));
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.set_fixed_latency(PERF_READ_LATENCY);
  u_mem.cfg.set_backpressure(0);
  rings[0].setup(16);
  rings[0].verbose = 0;
  wait_spad_ready();

  // Take the peak from BUILD0, four-bit formats doubling it
  axil.read32(16'(ABX_BUILD0), build0);
  peak = real'(build0[7:0]) * real'(build0[15:8]) * (four_bit ? 2.0 : 1.0);
  abx_tb_report::check(build0[7:0] == 8'(rows) && build0[15:8] == 8'(cols), $sformatf(
                       "BUILD0 gives %0d x %0d, the testbench %0d x %0d", build0[7:0],
                       build0[15:8], rows, cols));
  $display("[%0t] %s rate on %0d x %0d x %0d jobs, peak %0.0f products a cycle", $time, format,
           size_m, size_n, size_k, peak);

  // The count stands still while the block is idle
  read_array_busy(idle_before);
  wait_cycles(1000);
  read_array_busy(idle_after);
  abx_tb_report::check(idle_after == idle_before, $sformatf(
                       "ARRAY_BUSY moved from %0d to %0d on an idle block", idle_before,
                       idle_after));

  for (int t = 0; t < 4; t++) begin
    string orientation = $sformatf("A%s B%s", t[0] ? "t" : "n", t[1] ? "t" : "n");
    abx_job job = gemm_job($sformatf("rate_%s_t%0d", format, t), size_m, size_n, size_k,
                           in_format, out_format);
    longint unsigned busy;
    real products = real'(size_m) * real'(size_n) * real'(size_k);
    real rate;
    job.cmd.a_transposed = t[0];
    job.cmd.b_transposed = t[1];
    place_operands(job, 0, 0);
    rings[0].build(job);
    rate_busy(job, busy);
    posted++;

    // Compare the products over the busy cycles with the peak
    rate = busy == 0 ? 0.0 : products / real'(busy);
    $display("[%0t] perf: %s %s %0d busy cycles, %0.0f ideal, %0.1f products a cycle, peak %0.0f",
             $time, format, orientation, busy, products / peak, rate, peak);
    if (rate < peak * (1.0 - PERF_RATE_MARGIN)) slow++;
    if (rate > peak) above++;
    abx_tb_report::check(busy != 0, $sformatf("%s %s: ARRAY_BUSY did not move", format,
                                              orientation));
    abx_tb_report::check(rate >= peak * (1.0 - PERF_RATE_MARGIN), $sformatf(
                         "%s %s runs %0.1f products a busy cycle, below %0.0f %% of the peak of %0.0f",
                         format, orientation, rate, 100.0 * (1.0 - PERF_RATE_MARGIN), peak));
    abx_tb_report::check(rate <= peak, $sformatf(
                         "%s %s shows %0.1f products a busy cycle, above the peak of %0.0f",
                         format, orientation, rate, peak));
  end
  $display("[%0t] %0d of 4 orientations below the criterion, %0d above the peak", $time, slow,
           above);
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
