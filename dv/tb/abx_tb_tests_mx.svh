// MXFP4 rate, pass sequencing and short-pass tests

// K values of the MXFP4 sweep: inside, at and around one block, two blocks and two K steps
localparam int unsigned MX_SWEEP_K[10] = '{1, 15, 16, 17, 31, 32, 33, 48, 64, 1000};

// Write scales that differ from row to row and block to block, with a few at the
// E8M0 extremes when asked, so that scale addressing faults and FP32 overflow and
// underflow show in D
function automatic void mx_distinct_scales(abx_cmd cmd, bit extremes);
  int unsigned blocks = (cmd.k + 31) / 32;
  for (int unsigned b = 0; b < blocks; b++) begin
    for (int unsigned m = 0; m < cmd.m; m++)
    u_mem.store.write8(mx_scale_addr(cmd, 0, m, b), 8'(121 + (m * 5 + b * 3) % 11));
    for (int unsigned n = 0; n < cmd.n; n++)
    u_mem.store.write8(mx_scale_addr(cmd, 1, n, b), 8'(120 + (n * 3 + b * 7) % 13));
  end
  if (!extremes) return;

  // Overflow to infinity in row 0, underflow to subnormal or zero in row 1
  u_mem.store.write8(mx_scale_addr(cmd, 0, 0, 0), 8'hFE);
  u_mem.store.write8(mx_scale_addr(cmd, 1, 0, 0), 8'hF0);
  if (cmd.m > 1) u_mem.store.write8(mx_scale_addr(cmd, 0, 1, blocks - 1), 8'h00);
  if (cmd.n > 1) u_mem.store.write8(mx_scale_addr(cmd, 1, 1, blocks - 1), 8'h05);
endfunction

// Output format, activation, scale and bias of one case, walked so that every
// output format meets every activation with and without scale and bias
function automatic void mx_case_post(abx_cmd cmd, int unsigned index);
  int unsigned outputs[3] = '{ABX_OUT_FP32, ABX_OUT_INT8, ABX_OUT_E4M3};
  int unsigned activations[3] = '{ABX_ACT_NONE, ABX_ACT_RELU, ABX_ACT_CLAMP};
  cmd.out_format = outputs[index%3];
  cmd.activation = activations[(index/3)%3];
  cmd.scale_enable = (index / 9) % 2 == 0;
  cmd.bias_enable = (index / 2) % 2 == 1;
  if (cmd.activation == ABX_ACT_CLAMP) make_clamp(cmd);
  make_vectors(cmd, index % 7 == 3);
endfunction

// MXFP4 jobs with K from one element to two K steps, in every transpose
// combination, every output format and every post step, with distinct scales per
// row and block; an INT32 output is rejected as the validity checks say
task automatic test_top_mxfp4_k_sweep();
  int unsigned posted = 0;
  int unsigned index = 0;
  abx_job reject;
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with MXFP4");
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (MX_SWEEP_K[i]) begin
    for (int t = 0; t < 4; t++) begin
      abx_job job = gemm_job(
          $sformatf(
              "mx_k%0d_t%0d", MX_SWEEP_K[i], t
          ),
          abx_cfg_pkg::ARRAY_ROWS + 1 + 2 * t,
          abx_cfg_pkg::ARRAY_COLS - 1 + 2 * (i % 2),
          MX_SWEEP_K[i],
          ABX_IN_MXFP4,
          ABX_OUT_FP32
      );
      job.cmd.a_transposed = t[0];
      job.cmd.b_transposed = t[1];
      mx_case_post(job.cmd, index);
      place_operands(job, 2 * ((i + t) % 3), 2 * ((i + 2 * t) % 4));
      mx_distinct_scales(job.cmd, index % 5 == 4);
      rings[t%2].build(job);
      rings[t%2].post_when_free(job, 300_000);
      rings[t%2].notify();
      $display("[%0t] posted %s out %0d act %0d scale %0d bias %0d", $time, job.describe(),
               job.cmd.out_format, job.cmd.activation, job.cmd.scale_enable,
               job.cmd.bias_enable);
      if (job.predicted && job.exp_code != ABX_ST_OK)
        abx_tb_report::error($sformatf("%s: the model expects code %0h", job.describe(),
                                       job.exp_code));
      index++;
      posted++;
    end
  end

  // INT32 output with an MXFP4 input is invalid
  reject = gemm_job("mx_int32_out", 5, 7, 33, ABX_IN_MXFP4, ABX_OUT_INT32);
  place_operands(reject, 0, 0);
  rings[0].build(reject);
  rings[0].post_when_free(reject, 300_000);
  rings[0].notify();
  expect_model_code(reject, ABX_ST_CMD_INVALID, 5);
  posted++;
  finish_gemm(posted, 6_000_000);
endtask

// NaN scales of A rows and B columns in the first, a middle and the short last
// block, each against a zero partner, next to E4M3 jobs with NaN elements at the
// same places. E2M1 has no NaN code, so an MXFP4 NaN can only come from a scale.
task automatic test_top_mxfp4_nan();
  int unsigned posted = 0;
  int unsigned k_values[3] = '{17, 70, 1000};
  int unsigned formats[2] = '{ABX_IN_MXFP4, ABX_IN_E4M3};
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with E4M3 and MXFP4");
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (k_values[i]) begin
    foreach (formats[f]) begin
      for (int t = 0; t < 4; t++) begin
        abx_job job = gemm_job(
            $sformatf(
                "nan_%s_k%0d_t%0d", format_name(formats[f]), k_values[i], t
            ),
            abx_cfg_pkg::ARRAY_ROWS + 3,
            abx_cfg_pkg::ARRAY_COLS + 2,
            k_values[i],
            formats[f],
            ABX_OUT_FP32
        );
        abx_cmd cmd = job.cmd;
        int unsigned blocks = (cmd.k + 31) / 32;
        int unsigned block = t == 0 ? 0 : t == 1 ? blocks / 2 : blocks - 1;
        int unsigned block_k = cmd.k - 32 * block > 32 ? 32 : cmd.k - 32 * block;
        int unsigned k = 32 * block + (block_k - 1) / 2;
        int unsigned row = 1 + (i + t) % (cmd.m - 1);
        int unsigned col = 1 + (2 * i + t) % (cmd.n - 1);
        int unsigned zero_col = 0;
        cmd.a_transposed = t[0];
        cmd.b_transposed = t[1];
        if (t == 3) begin
          cmd.out_format  = f == 0 ? ABX_OUT_E4M3 : ABX_OUT_INT8;
          cmd.activation  = ABX_ACT_RELU;
          cmd.bias_enable = 1;
          make_vectors(cmd, 0);
        end
        place_operands(job, 2, 4);
        if (formats[f] == ABX_IN_MXFP4) mx_distinct_scales(cmd, 0);

        // Column 0 of B is zero, so a NaN row of A shows even against zero
        for (int unsigned kk = 0; kk < cmd.k; kk++) put_b(cmd, kk, zero_col, 8'h00);
        if (formats[f] == ABX_IN_MXFP4) begin
          u_mem.store.write8(mx_scale_addr(cmd, 0, row, block), 8'hFF);
          u_mem.store.write8(mx_scale_addr(cmd, 1, col, blocks - 1 - block), 8'hFF);
        end else begin
          put_a(cmd, row, k, t[0] ? 8'hFF : 8'h7F);
          put_b(cmd, cmd.k - 1 - k, col, t[1] ? 8'h7F : 8'hFF);
        end
        rings[t%2].build(job);
        rings[t%2].post_when_free(job, 300_000);
        rings[t%2].notify();
        posted++;

        // The model must follow the NaN rule for FP32 output
        if (cmd.out_format == ABX_OUT_FP32 && job.predicted) begin
          for (int unsigned n = 0; n < cmd.n; n++)
          abx_tb_report::check(
              expected_word(job, row, n) == 32'h7FC0_0000, $sformatf(
              "model: D[%0d][%0d] of %s is %h, not NaN", row, n, job.name,
              expected_word(job, row, n)));
          for (int unsigned m = 0; m < cmd.m; m++)
          abx_tb_report::check(
              expected_word(job, m, col) == 32'h7FC0_0000, $sformatf(
              "model: D[%0d][%0d] of %s is %h, not NaN", m, col, job.name,
              expected_word(job, m, col)));
          abx_tb_report::check(expected_word(job, 0, zero_col) == 32'h0000_0000, $sformatf(
                               "model: D[0][0] of %s is %h, not +0", job.name,
                               expected_word(job, 0, zero_col)));
        end
      end
    end
  end
  finish_gemm(posted, 6_000_000);
endtask

// Post one job of a format with its post steps drawn, without a doorbell
task automatic mx_post_job(int unsigned q, string name, int unsigned in_format, int unsigned m,
                           int unsigned n, int unsigned k, int unsigned transpose);
  bit four_bit = in_format == ABX_IN_INT4 || in_format == ABX_IN_MXFP4;
  abx_job job = gemm_job(name, m, n, k, in_format,
                         in_format == ABX_IN_INT8 || in_format == ABX_IN_INT4 ? ABX_OUT_INT32 :
                         ABX_OUT_FP32);
  job.cmd.a_transposed = transpose[0];
  job.cmd.b_transposed = transpose[1];
  random_post(job.cmd);
  place_operands(job, four_bit ? 2 * (transpose % 2) : transpose, four_bit ? 2 : 1);
  if (in_format == ABX_IN_MXFP4) mx_distinct_scales(job.cmd, 0);
  rings[q].build(job);
  rings[q].post_when_free(job, 300_000);
  $display("[%0t] posted %s on queue %0d out %0d act %0d", $time, job.describe(), q,
           job.cmd.out_format, job.cmd.activation);
  if (job.predicted && job.exp_code != ABX_ST_OK)
    abx_tb_report::error($sformatf("%s: the model expects code %0h", job.describe(),
                                   job.exp_code));
endtask

// E4M3 and MXFP4 jobs alternating on one queue, posted before one doorbell so
// that their passes follow each other in the feeder, then E4M3 on one queue and
// MXFP4 on two others at once
task automatic test_top_fp_back_to_back();
  int unsigned posted = 0;
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned k_values[6] = '{32, 64, 33, 96, 17, abx_cfg_pkg::K_STEP + 32};
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with E4M3 and MXFP4");
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int q = 0; q < 3; q++) rings[q].setup(64);

  // One queue, formats alternating job by job
  for (int unsigned i = 0; i < 8; i++)
  mx_post_job(0, $sformatf("b2b_q0_%0d", i), i % 2 ? ABX_IN_MXFP4 : ABX_IN_E4M3,
              rows * (1 + i % 2) + i % 3, cols + i % 2, k_values[i%6], i % 4);
  posted += 8;
  rings[0].notify();
  rings[0].drain(3_000_000);

  // Three queues at once, each with its own format order
  for (int unsigned i = 0; i < 4; i++) begin
    mx_post_job(0, $sformatf("b2b_e4m3_%0d", i), ABX_IN_E4M3, rows + i, cols * 2 - i,
                k_values[(i+1)%6], i);
    mx_post_job(1, $sformatf("b2b_mx_%0d", i), ABX_IN_MXFP4, rows * 2 - i, cols + i,
                k_values[(i+2)%6], 3 - i);
    mx_post_job(2, $sformatf("b2b_mix_%0d", i), i % 2 ? ABX_IN_E4M3 : ABX_IN_MXFP4, rows + 2 * i,
                cols + 1, k_values[(i+3)%6], (i + 1) % 4);
  end
  posted += 12;
  for (int q = 0; q < 3; q++) rings[q].notify();
  finish_gemm(posted, 6_000_000);
endtask

// INT4 and MXFP4 alternating, both four-bit, at their shortest passes and blocks
// and over K steps, on one queue and in opposite order on a second
task automatic test_top_int4_mxfp4_alternate();
  int unsigned posted = 0;
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned k_values[5] = '{64, 32, 66, 130, abx_cfg_pkg::K_STEP + 64};
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with MXFP4");
    return;
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(64);
  rings[1].setup(64);
  for (int unsigned i = 0; i < 10; i++) begin
    mx_post_job(0, $sformatf("alt_q0_%0d", i), i % 2 ? ABX_IN_MXFP4 : ABX_IN_INT4,
                rows + i % 3, cols * (1 + i % 2), k_values[i%5], i % 4);
    posted++;
  end
  rings[0].notify();
  rings[0].drain(3_000_000);
  for (int unsigned i = 0; i < 6; i++) begin
    mx_post_job(0, $sformatf("alt_a_%0d", i), i % 2 ? ABX_IN_MXFP4 : ABX_IN_INT4, rows * 2,
                cols + i, k_values[(i+1)%5], i % 4);
    mx_post_job(1, $sformatf("alt_b_%0d", i), i % 2 ? ABX_IN_INT4 : ABX_IN_MXFP4, rows + i,
                cols * 2, k_values[(i+3)%5], (i + 2) % 4);
    posted += 2;
  end
  rings[0].notify();
  rings[1].notify();
  finish_gemm(posted, 6_000_000);
endtask

// INT8 and INT4 jobs of several tiles whose K ends one element, or eight, past a
// K step, so that a one-element pass follows a full K step at once, and the
// first pass of the next job follows that short pass
task automatic test_top_int_short_after_long();
  int unsigned posted = 0;
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned k_values[$] = '{513, 520};
  int unsigned formats[2] = '{ABX_IN_INT8, ABX_IN_INT4};
  if (abx_cfg_pkg::K_STEP != 512) begin
    k_values.push_back(abx_cfg_pkg::K_STEP + 1);
    k_values.push_back(abx_cfg_pkg::K_STEP + 8);
  end
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(64);
  rings[1].setup(64);
  foreach (k_values[i]) begin
    foreach (formats[f]) begin
      for (int t = 0; t < 4; t++) begin
        mx_post_job(t % 2, $sformatf("short_%s_k%0d_t%0d", format_name(formats[f]), k_values[i], t),
                    formats[f], 2 * rows + (t == 3 ? 1 : 0), 2 * cols + t, k_values[i], t);
        posted++;
      end
    end
    rings[0].notify();
    rings[1].notify();
  end
  finish_gemm(posted, 6_000_000);
endtask

// Tag registers of one array cell: its valid, block or pass end, sequence and
// tag parity flops, or those named by the TAG fragment. The cell is found by
// its generate path, g_row[r].g_col[c], as the fault-injection testbench names
// it, or by CELL=prefix for a path of the form prefix[r].g_col[c].
function automatic void cell_tag_flops(int unsigned row, int unsigned column, ref int found[$]);
  string tags[$] = '{".valid_r", ".last_r", ".pass_last_r", ".seq_r", ".tag_parity_r"};
  string tag;
  string prefix = "g_row";
  string cell_path;
  void'($value$plusargs("CELL=%s", prefix));
  if ($value$plusargs("TAG=%s", tag)) tags = '{tag};
  cell_path = $sformatf("%s[%0d].g_col[%0d].", prefix, row, column);
  found.delete();
  for (int i = 0; i < flop_count(); i++) begin
    string name = flop_name(i);
    if (!abx_tb_report::contains(name, cell_path)) continue;
    foreach (tags[t])
    if (abx_tb_report::contains(name, tags[t])) begin
      found.push_back(i);
      break;
    end
  end
endfunction

// One upset of a cell's tags in an MXFP4 pass, in the last column of the first
// half row, the first column of the second half and the last column: the pass
// is retried once and D is exact. Attempts per column go on until one upset was
// charged and retried, and the next job on the block must be exact too.
task automatic test_top_mxfp4_tag_upset();
  int unsigned attempts = 12;
  int unsigned half_cols = abx_cfg_pkg::ARRAY_COLS / 2;
  int unsigned columns[3] = '{half_cols - 1, half_cols, abx_cfg_pkg::ARRAY_COLS - 1};
  void'($value$plusargs("ATTEMPTS=%d", attempts));
  if (!abx_cfg_pkg::FP_ENABLE) begin
    abx_tb_report::error("test needs a build with MXFP4");
    return;
  end
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  foreach (columns[c]) begin
    int unsigned retried_jobs = 0;
    int unsigned live = 0;
    for (int unsigned a = 0; a < attempts && retried_jobs == 0; a++) begin
      int unsigned row = $urandom % abx_cfg_pkg::ARRAY_ROWS;
      int found[$];
      int flop;
      int bit_index;
      abx_job job;
      abx_job returned[$];
      bit seen;
      bit changed;
      bit retried;
      int unsigned from;
      cell_tag_flops(row, columns[c], found);
      if (found.size() == 0) begin
        abx_tb_report::error($sformatf("no tag register found in the cell of row %0d column %0d",
                                       row, columns[c]));
        return;
      end
      flop = found[$urandom%found.size()];
      bit_index = $urandom % flop_width(flop);
      fresh_block();

      // One MXFP4 pass over the whole array, three blocks with a short last one
      job = gemm_job($sformatf("tag_c%0d_%0d", columns[c], a), abx_cfg_pkg::ARRAY_ROWS,
                     abx_cfg_pkg::ARRAY_COLS, 80 + $urandom % 16, ABX_IN_MXFP4, ABX_OUT_FP32);
      job.cmd.a_transposed = $urandom % 2;
      job.cmd.b_transposed = $urandom % 2;
      if ($urandom % 2) mx_case_post(job.cmd, $urandom % 18);
      place_operands(job, $urandom % 4 * 2, $urandom % 4 * 2);
      mx_distinct_scales(job.cmd, 0);
      from = u_mem.log.reads.size();
      rings[0].build(job);
      rings[0].post(job);
      rings[0].notify();
      wait_operand_read(0, from, 200_000, seen);

      // Upset in the half cycle after the tag takes a new value, so that it lands
      // while the pass runs through the cell
      wait_flop_change(flop, 20_000, changed);
      wait_cycles($urandom % 24);
      upset(flop, bit_index);
      if (changed) live++;
      $display("[%0t] column %0d attempt %0d: upset %s bit %0d%s", $time, columns[c], a,
               flop_name(flop), bit_index, changed ? "" : ", register unchanged before");

      // The job must come back OK and exact, with at most one retry
      scoreboard.expect_no_retry = 0;
      drain_returns(rings[0], 0, returned, 400_000);
      if (returned.size() == 0) return;
      check_upset_ok(job, retried);
      if (retried) retried_jobs++;
      check_block_goes_on(2000 + a);
      if (abx_tb_report::errors != 0) return;
    end
    $display("[%0t] column %0d: %0d upsets landed in a changing tag register, %0d retried", $time,
             columns[c], live, retried_jobs);
    abx_tb_report::check(retried_jobs > 0, $sformatf(
                         "no tag upset in column %0d was retried in %0d jobs", columns[c],
                         attempts));
  end
endtask
