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
