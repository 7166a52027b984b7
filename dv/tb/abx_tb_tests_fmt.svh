// INT4, E4M3 and MXFP4 tests

function automatic string format_name(int unsigned in_format);
  case (in_format)
    ABX_IN_INT8: return "int8";
    ABX_IN_INT4: return "int4";
    ABX_IN_E4M3: return "e4m3";
    default: return "mxfp4";
  endcase
endfunction

// Skip formats the build does not have, as BUILD0 lists them
function automatic bit format_supported(int unsigned in_format);
  if (in_format == ABX_IN_E4M3 || in_format == ABX_IN_MXFP4) return abx_cfg_pkg::FP_ENABLE;
  return 1;
endfunction

// Expected D word of an FP32 job without post steps, from the model's writes
function automatic bit [31:0] expected_word(abx_job job, int unsigned m, int unsigned n);
  longint unsigned addr = job.d_row_addr(m) + 4 * longint'(n);
  foreach (job.exp_writes[w]) begin
    abx_expect_write write = job.exp_writes[w];
    if (addr >= write.addr && addr + 3 < write.addr + write.len) begin
      longint unsigned offset = addr - write.addr;
      return {write.data[offset+3], write.data[offset+2], write.data[offset+1], write.data[offset]};
    end
  end
  return 32'hDEAD_DEAD;
endfunction

// FP formats at K = 1, 33, 40 and 64 and at the K-step edge, with drains close together
task automatic test_top_fp_drain_spacing();
  int unsigned posted = 0;
  int unsigned k_values[5] = '{1, 33, 40, 64, abx_cfg_pkg::K_STEP + 1};
  int unsigned formats[3] = '{ABX_IN_E4M3, ABX_IN_MXFP4, ABX_IN_INT4};
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (formats[f]) begin
    if (!format_supported(formats[f])) continue;
    foreach (k_values[i]) begin
      abx_job job = gemm_job(
          $sformatf(
              "drain_%s_k%0d", format_name(formats[f]), k_values[i]
          ),
          abx_cfg_pkg::ARRAY_ROWS * (1 + i % 3) + i,
          abx_cfg_pkg::ARRAY_COLS * (1 + i % 2) + 1,
          k_values[i],
          formats[f],
          ABX_OUT_FP32
      );
      job.cmd.a_transposed = i % 2;
      job.cmd.b_transposed = (i + f) % 2;
      if (i % 2 == 1) random_post(job.cmd);
      gemm_post(i % 2, job, 1, i == 2, 2 * (i % 3), 2 * (i % 2));
      posted++;
    end
  end
  finish_gemm(posted);
endtask

// Four-bit operands with odd K, every transpose, edge tiles and random padding nibbles
task automatic test_top_four_bit_padding();
  int unsigned posted = 0;
  int unsigned k_values[3] = '{1, 3, 33};
  int unsigned formats[2] = '{ABX_IN_INT4, ABX_IN_MXFP4};
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (formats[f]) begin
    if (!format_supported(formats[f])) continue;
    foreach (k_values[i]) begin
      for (int t = 0; t < 4; t++) begin
        abx_job job = gemm_job(
            $sformatf(
                "four_bit_%s_k%0d_t%0d", format_name(formats[f]), k_values[i], t
            ),
            abx_cfg_pkg::ARRAY_ROWS + 1 + 2 * t,
            abx_cfg_pkg::ARRAY_COLS - 1 + 2 * i,
            k_values[i],
            formats[f],
            formats[f] == ABX_IN_INT4 ? ABX_OUT_INT32 : ABX_OUT_FP32
        );
        job.cmd.a_transposed = t[0];
        job.cmd.b_transposed = t[1];
        gemm_post(t % 2, job, 1, 0, 2 * ($urandom % 5), 2 * ($urandom % 5) + 1);
        posted++;
      end
    end
  end
  finish_gemm(posted);
endtask

// NaN elements and NaN scales poison exactly their blocks, padding NaNs nothing
task automatic test_top_fp_nan_propagation();
  int unsigned posted = 0;
  abx_job checks[$];
  int unsigned nan_rows[$];
  int unsigned nan_cols[$];
  if (!abx_cfg_pkg::FP_ENABLE) begin
    $display("[%0t] the %s build has no FP formats", $time, BUILD_NAME);
    abx_tb_report::error("test needs a build with E4M3 and MXFP4");
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(16);
  for (int c = 0; c < 8; c++) begin
    int unsigned in_format = c < 4 ? ABX_IN_E4M3 : ABX_IN_MXFP4;
    abx_job job = gemm_job(
        $sformatf(
            "nan_%0d", c
        ),
        abx_cfg_pkg::ARRAY_ROWS + 3,
        abx_cfg_pkg::ARRAY_COLS + 2,
        c % 2 ? 40 : 70,
        in_format,
        ABX_OUT_FP32
    );
    abx_cmd cmd = job.cmd;
    int unsigned row = 1 + $urandom % (cmd.m - 1);
    int unsigned col = $urandom % cmd.n;
    int unsigned k = 32 + $urandom % (cmd.k - 32);
    cmd.a_transposed = c % 2;
    cmd.b_transposed = (c / 2) % 2;
    if (c == 3 || c == 7) begin
      cmd.out_format  = c == 3 ? ABX_OUT_INT8 : ABX_OUT_E4M3;
      cmd.activation  = ABX_ACT_RELU;
      cmd.bias_enable = 1;
      make_vectors(cmd, 0);
    end
    place_operands(job, 4, 2);

    // Column 0 of B is zero, so a NaN row shows even against zero
    for (int unsigned kk = 0; kk < cmd.k; kk++) put_b(cmd, kk, 0, 8'h00);
    if (in_format == ABX_IN_E4M3) begin
      put_a(cmd, row, k, c % 2 ? 8'hFF : 8'h7F);
      put_b(cmd, k / 2, col, 8'h7F);
      // NaN codes in padding columns of A
      for (int unsigned r = 0; r < cmd.a_rows(); r++)
      for (int unsigned p = cmd.a_row_extent(); p < cmd.lda; p++)
      put_element(cmd, cmd.a_addr, cmd.lda, r, p, 8'h7F);
    end else begin
      u_mem.store.write8(mx_scale_addr(cmd, 0, row, k / 32), 8'hFF);
      u_mem.store.write8(mx_scale_addr(cmd, 1, col, 0), 8'hFF);
    end
    rings[c%2].build(job);
    rings[c%2].post(job);
    rings[c%2].notify();
    posted++;

    // The model must agree with the NaN rule for plain FP32 output
    if (cmd.out_format == ABX_OUT_FP32 && job.predicted) begin
      for (int unsigned n = 0; n < cmd.n; n++)
      abx_tb_report::check(
          expected_word(job, row, n) == 32'h7FC0_0000, $sformatf(
          "model: D[%0d][%0d] of %s is %h, not NaN", row, n, job.name, expected_word(job, row, n)));
      for (int unsigned m = 0; m < cmd.m; m++)
      abx_tb_report::check(
          expected_word(job, m, col) == 32'h7FC0_0000, $sformatf(
          "model: D[%0d][%0d] of %s is %h, not NaN", m, col, job.name, expected_word(job, m, col)));
      if (col != 0 && row != 0)
        abx_tb_report::check(expected_word(job, 0, 0) != 32'h7FC0_0000, $sformatf(
                             "model: D[0][0] of %s is NaN", job.name));
    end
  end
  finish_gemm(posted);
endtask

// Input formats the build has
function automatic void build_formats(ref int unsigned formats[$], input bit with_int8 = 0);
  formats.delete();
  if (with_int8) formats.push_back(ABX_IN_INT8);
  formats.push_back(ABX_IN_INT4);
  if (abx_cfg_pkg::FP_ENABLE) begin
    formats.push_back(ABX_IN_E4M3);
    formats.push_back(ABX_IN_MXFP4);
  end
endfunction

// K from the cases that matter for block sums, else random
function automatic int unsigned format_k(int unsigned index);
  case (index % 7)
    0: return 1;
    1: return 2 + $urandom % 30;
    2: return 33;
    3: return 32;
    4: return 64 + 1 + $urandom % 31;
    5: return 32 * (1 + $urandom % 3) + 1 + $urandom % 31;
    default: return 1 + $urandom % 140;
  endcase
endfunction

// One NaN element or NaN scale inside the job's operands
function automatic string plant_nan(abx_cmd cmd);
  int unsigned m = $urandom % cmd.m;
  int unsigned n = $urandom % cmd.n;
  int unsigned k = $urandom % cmd.k;
  if (cmd.in_format == ABX_IN_E4M3) begin
    if ($urandom % 2) begin
      put_a(cmd, m, k, $urandom % 2 ? 8'h7F : 8'hFF);
      return $sformatf("NaN A[%0d][%0d]", m, k);
    end
    put_b(cmd, k, n, $urandom % 2 ? 8'h7F : 8'hFF);
    return $sformatf("NaN B[%0d][%0d]", k, n);
  end
  if ($urandom % 2) begin
    u_mem.store.write8(mx_scale_addr(cmd, 0, m, k / 32), 8'hFF);
    return $sformatf("NaN scale of A row %0d block %0d", m, k / 32);
  end
  u_mem.store.write8(mx_scale_addr(cmd, 1, n, k / 32), 8'hFF);
  return $sformatf("NaN scale of B column %0d block %0d", n, k / 32);
endfunction

// Post one job of a given format with random sizes, transposes and post steps
task automatic post_format_job(int unsigned q, string name, int unsigned in_format,
                               int unsigned k, int unsigned transpose, bit nan);
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  abx_job job = gemm_job(name, 1 + $urandom % (2 * rows + 3), 1 + $urandom % (2 * cols + 3), k,
                         in_format, ABX_OUT_INT32);
  string note = "";
  job.cmd.a_transposed = transpose[0];
  job.cmd.b_transposed = transpose[1];
  random_post(job.cmd, 1);
  if ($urandom % 4 == 0) job.cmd.ldd = job.cmd.n + 1 + $urandom % 9;
  place_operands(job, $urandom % 3 * 2, $urandom % 3 * 2);
  if (nan && (in_format == ABX_IN_E4M3 || in_format == ABX_IN_MXFP4)) note = plant_nan(job.cmd);
  rings[q].build(job, job.cmd.m > 1 ? 1 + $urandom % 2 : 1);
  rings[q].post_when_free(job, 150_000);
  rings[q].notify();
  $display("[%0t] posted %s %s out %0d act %0d scale %0d bias %0d %s", $time, job.describe(),
           format_name(in_format), job.cmd.out_format, job.cmd.activation,
           job.cmd.scale_enable, job.cmd.bias_enable, note);
  if (job.predicted && job.exp_code != ABX_ST_OK)
    abx_tb_report::error($sformatf("%s: the model expects code %0h", job.describe(), job.exp_code));
endtask

// Every format of the build over random shapes, transposes, outputs and NaNs
task automatic test_top_fmt_random();
  int unsigned jobs = 24;
  int unsigned formats[$];
  void'($value$plusargs("JOBS=%d", jobs));
  build_formats(formats);
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  for (int q = 0; q < 2; q++) rings[q].setup(16);
  for (int unsigned i = 0; i < jobs; i++) begin
    int unsigned in_format = formats[i%formats.size()];
    post_format_job($urandom % 2, $sformatf("fmt_%0d", i), in_format, format_k(i / formats.size()),
                    (i / formats.size()) % 4, $urandom % 4 == 0);
    wait_cycles($urandom % 500);
  end
  finish_gemm(jobs);
endtask

// Formats alternating on one queue, and different formats on other queues at once
task automatic test_top_fmt_mix();
  int unsigned formats[$];
  int unsigned posted = 0;
  int unsigned rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  build_formats(formats, 1);
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int q = 0; q < 3; q++) rings[q].setup(16);
  for (int unsigned r = 0; r < rounds; r++) begin
    // One queue cycles through every format back to back
    foreach (formats[f]) begin
      post_format_job(0, $sformatf("mix_q0_%0d_%0d", r, f), formats[f], format_k(r + f), r + f,
                      0);
      posted++;
    end

    // Two other queues run different formats meanwhile
    for (int q = 1; q < 3; q++) begin
      int unsigned pick = (r + q) % formats.size();
      post_format_job(q, $sformatf("mix_q%0d_%0d", q, r), formats[pick], format_k(r + q + 2),
                      r + q, 0);
      posted++;
    end
  end
  finish_gemm(posted);
endtask

// E4M3 output above 448 saturates, checked bit-exact and provoked for sure
task automatic test_top_fp_e4m3_saturation();
  int unsigned formats[$];
  int unsigned posted = 0;
  int unsigned saturated = 0;
  abx_job jobs[$];
  build_formats(formats, 1);
  build_env();
  dut_memory();
  rings[0].setup(16);
  foreach (formats[f]) begin
    abx_job job = gemm_job(
        $sformatf(
            "sat_%s", format_name(formats[f])
        ),
        abx_cfg_pkg::ARRAY_ROWS + 2,
        abx_cfg_pkg::ARRAY_COLS + 3,
        40,
        formats[f],
        ABX_OUT_E4M3
    );
    job.cmd.a_transposed = f % 2;
    job.cmd.b_transposed = f / 2;
    job.cmd.scale_enable = 1;
    job.cmd.activation = f == 1 ? ABX_ACT_RELU : ABX_ACT_NONE;
    job.cmd.scale_addr = u_mem.store.alloc(4 * longint'(job.cmd.n), 4);

    // Scales push most sums past 448, of both signs, some onto the rounding edge
    for (int unsigned n = 0; n < job.cmd.n; n++)
    u_mem.store.write32(job.cmd.scale_addr + 4 * n,
                        n % 5 == 0 ? 32'h3F80_0000 : fp32_near(8 + int'(n % 7), 0));
    place_operands(job, 2, 0);
    rings[0].build(job);
    rings[0].post_when_free(job, 150_000);
    rings[0].notify();
    jobs.push_back(job);
    posted++;
  end

  // The model must see saturation somewhere, or the test proves nothing
  foreach (jobs[j])
  foreach (jobs[j].exp_writes[w])
  if (!scoreboard.is_status_write(jobs[j], jobs[j].exp_writes[w]))
    foreach (jobs[j].exp_writes[w].data[i])
    if (jobs[j].exp_writes[w].data[i][6:0] == 7'h7E) saturated++;
  abx_tb_report::check(saturated > 0, "the model predicts no saturated E4M3 output");
  $display("[%0t] %0d outputs at the E4M3 limit", $time, saturated);
  finish_gemm(posted);
endtask

// A build without FP formats rejects E4M3 and MXFP4 and goes on with the next job
task automatic test_top_fmt_reject();
  int unsigned posted = 0;
  int unsigned rejected[2] = '{ABX_IN_E4M3, ABX_IN_MXFP4};
  if (abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build without FP formats");
    return;
  end
  build_env();
  dut_memory();
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (rejected[f]) begin
    abx_job job = gemm_job($sformatf("reject_%s", format_name(rejected[f])), 9, 7, 33, rejected[f],
                           ABX_OUT_FP32);
    abx_job after = gemm_job($sformatf("after_%s", format_name(rejected[f])), 9, 7, 33,
                             ABX_IN_INT4);
    place_operands(job, 0, 0);
    rings[f].build(job);
    rings[f].post_when_free(job);
    expect_model_code(job, ABX_ST_CMD_INVALID, 3);
    place_operands(after, 0, 0);
    rings[f].build(after);
    rings[f].post_when_free(after);
    rings[f].notify();
    posted += 2;
  end
  finish_gemm(posted);
endtask

// Full super-tile MXFP4 jobs in every transpose combination, scales varying by row and block
task automatic test_top_mxfp4_super_tile();
  int unsigned size_m = abx_cfg_pkg::SUPER_M;
  int unsigned size_n = abx_cfg_pkg::SUPER_N;
  int unsigned size_k = 2 * abx_cfg_pkg::K_STEP;
  int unsigned posted = 0;
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with MXFP4");
    return;
  end
  void'($value$plusargs("MX_M=%d", size_m));
  void'($value$plusargs("MX_N=%d", size_n));
  void'($value$plusargs("MX_K=%d", size_k));
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  for (int t = 0; t < 4; t++) begin
    abx_job job = gemm_job($sformatf("mx_super_t%0d", t), size_m, size_n, size_k, ABX_IN_MXFP4,
                           ABX_OUT_FP32);
    abx_cmd cmd = job.cmd;
    int unsigned blocks = (size_k + 31) / 32;
    cmd.a_transposed = t[0];
    cmd.b_transposed = t[1];
    place_operands(job, 0, 2);
    for (int unsigned b = 0; b < blocks; b++) begin
      for (int unsigned m = 0; m < cmd.m; m++)
      u_mem.store.write8(mx_scale_addr(cmd, 0, m, b), 8'(112 + (m * 7 + b * 3) % 29));
      for (int unsigned n = 0; n < cmd.n; n++)
      u_mem.store.write8(mx_scale_addr(cmd, 1, n, b), 8'(113 + (n * 5 + b * 11) % 27));
    end
    rings[t%2].build(job);
    rings[t%2].post_when_free(job, 4_000_000);
    rings[t%2].notify();
    posted++;
  end
  finish_gemm(posted, 40_000_000);
endtask
