// INT8 GEMM tests

// FP32 constants
localparam bit [31:0] FP32_POS_ZERO = 32'h0000_0000;
localparam bit [31:0] FP32_NEG_ZERO = 32'h8000_0000;
localparam bit [31:0] FP32_POS_INF = 32'h7F80_0000;
localparam bit [31:0] FP32_NEG_INF = 32'hFF80_0000;
localparam bit [31:0] FP32_QUIET_NAN = 32'h7FA0_0000;
localparam bit [31:0] FP32_SUBNORMAL = 32'h0000_0001;

// FP32 value m x 2^e with a random 23-bit fraction
function automatic bit [31:0] fp32_near(int exponent, bit negative);
  bit [31:0] value;
  value[31] = negative;
  value[30:23] = 8'(127 + exponent);
  value[22:0] = 23'($urandom);
  return value;
endfunction

// Sizes worth hitting in this build: tile, super-tile and K-step edges
function automatic void edge_sizes(ref int unsigned m_sizes[$], ref int unsigned n_sizes[$],
                                   ref int unsigned k_sizes[$]);
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned super_m = abx_cfg_pkg::SUPER_M;
  int unsigned super_n = abx_cfg_pkg::SUPER_N;
  int unsigned k_step = abx_cfg_pkg::K_STEP;
  m_sizes = '{1, 2, rows - 1, rows, rows + 1, 2 * rows + 3, super_m - 1, super_m + 1};
  n_sizes = '{1, 3, cols - 1, cols, cols + 1, 2 * cols + 5, super_n - 1, super_n + 1};
  k_sizes = '{1, 2, 31, 32, 33, k_step - 1, k_step, k_step + 1, 2 * k_step + 7};
endfunction

// Size limits of random jobs, kept small in the large builds
function automatic int unsigned dim_limit(string which);
  int unsigned value;
  case (which)
    "M": value = BUILD_NAME == "small" ? 2 * abx_cfg_pkg::SUPER_M + 9 : 72;
    "N": value = BUILD_NAME == "small" ? 2 * abx_cfg_pkg::SUPER_N + 9 : 72;
    default: value = BUILD_NAME == "small" ? 2 * abx_cfg_pkg::K_STEP + 9 : 140;
  endcase
  void'($value$plusargs({"MAX", which, "=%d"}, value));
  return value;
endfunction

function automatic int unsigned pick_dim(int unsigned limit, const ref int unsigned edges[$]);
  if ($urandom % 2) begin
    int unsigned value = edges[$urandom%edges.size()];
    if (value >= 1 && value <= limit) return value;
  end
  return 1 + $urandom % limit;
endfunction

// Per-column scale near 1 / (K x 2^12) so INT8 and E4M3 outputs do not all saturate
function automatic void make_vectors(abx_cmd cmd, bit specials);
  int unsigned log_k = $clog2(cmd.k + 1);
  if (cmd.scale_enable) begin
    cmd.scale_addr = u_mem.store.alloc(4 * longint'(cmd.n), 4);
    for (int unsigned n = 0; n < cmd.n; n++) begin
      bit [31:0] value = fp32_near(-(int'(log_k) + 8 + int'($urandom % 5)), 1'($urandom % 4 == 0));
      if (specials && $urandom % 8 == 0) begin
        case ($urandom % 6)
          0: value = FP32_POS_ZERO;
          1: value = FP32_NEG_ZERO;
          2: value = FP32_POS_INF;
          3: value = FP32_QUIET_NAN;
          4: value = FP32_SUBNORMAL;
          default: value = fp32_near(-130 + int'($urandom % 4), 0);
        endcase
      end
      u_mem.store.write32(cmd.scale_addr + 4 * n, value);
    end
  end
  if (cmd.bias_enable) begin
    cmd.bias_addr = u_mem.store.alloc(4 * longint'(cmd.n), 4);
    for (int unsigned n = 0; n < cmd.n; n++) begin
      bit [31:0] value = fp32_near(int'($urandom % 7) - 2, 1'($urandom));
      if (specials && $urandom % 8 == 0) begin
        case ($urandom % 5)
          0: value = FP32_NEG_ZERO;
          1: value = FP32_NEG_INF;
          2: value = FP32_POS_INF;
          3: value = 32'hFFC0_1234;
          default: value = FP32_SUBNORMAL;
        endcase
      end
      u_mem.store.write32(cmd.bias_addr + 4 * n, value);
    end
  end
endfunction

// Random clamp bounds, now and then crossed, signed zero or NaN
function automatic void make_clamp(abx_cmd cmd);
  cmd.clamp_low  = fp32_near(int'($urandom % 6) - 1, 1);
  cmd.clamp_high = fp32_near(int'($urandom % 6) - 1, 0);
  case ($urandom % 10)
    0: cmd.clamp_low = FP32_NEG_ZERO;
    1: cmd.clamp_high = FP32_POS_ZERO;
    2: cmd.clamp_low = FP32_QUIET_NAN;
    3: begin
      bit [31:0] swap = cmd.clamp_low;
      cmd.clamp_low  = cmd.clamp_high;
      cmd.clamp_high = swap;
    end
    default: ;
  endcase
endfunction

// Random output format and post steps
function automatic void random_post(abx_cmd cmd, bit specials = 0);
  cmd.out_format = $urandom % 4;
  if (cmd.in_format != ABX_IN_INT8 && cmd.in_format != ABX_IN_INT4 &&
      cmd.out_format == ABX_OUT_INT32)
    cmd.out_format = ABX_OUT_FP32;
  if (cmd.out_format == ABX_OUT_INT32) return;
  cmd.scale_enable = $urandom % 3 != 0;
  cmd.bias_enable  = $urandom % 2;
  cmd.activation   = $urandom % 3;
  if (cmd.activation == ABX_ACT_CLAMP) make_clamp(cmd);
  make_vectors(cmd, specials);
endfunction

// Build, post and ring one job with operands in random surroundings
task automatic gemm_post(int unsigned q, abx_job job, int unsigned d_parts = 1, bit indirect = 0,
                         int unsigned lda_pad = 0, int unsigned ldb_pad = 0);
  place_operands(job, lda_pad, ldb_pad);
  rings[q].build(job, 1, indirect);
  if (d_parts > 1) begin
    int unsigned rows[$];
    random_rows(job.cmd.m, d_parts, rows);
    split_d(job, rows);
  end
  rings[q].post_when_free(job, 150_000);
  rings[q].notify();
  if (job.predicted && job.exp_code != ABX_ST_OK)
    abx_tb_report::error(
        $sformatf(
        "%s: the model expects code %0h for a well-formed job", job.describe(), job.exp_code));
endtask

// Wait for every queue and check that every job was compared
task automatic finish_gemm(int unsigned posted, longint unsigned timeout = 2_000_000);
  finish_rings(timeout);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));
  $display("[%0t] %0d jobs checked, %0d D bytes compared", $time, scoreboard.checked,
           scoreboard.bytes_compared);
endtask

// Random sizes, transposes, outputs and D splits on every queue under stress
task automatic test_top_int8_random();
  int unsigned jobs = 12;
  int unsigned m_sizes[$];
  int unsigned n_sizes[$];
  int unsigned k_sizes[$];
  void'($value$plusargs("JOBS=%d", jobs));
  edge_sizes(m_sizes, n_sizes, k_sizes);
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(q == 0 ? 4 : 16);
  for (int unsigned i = 0; i < jobs; i++) begin
    int unsigned q = $urandom % NUM_QUEUES;
    int unsigned parts;
    bit indirect;
    abx_job job = gemm_job(
        $sformatf(
            "int8_random_%0d", i
        ),
        pick_dim(
            dim_limit("M"), m_sizes
        ),
        pick_dim(
            dim_limit("N"), n_sizes
        ),
        pick_dim(
            dim_limit("K"), k_sizes)
    );
    job.cmd.a_transposed = $urandom % 2;
    job.cmd.b_transposed = $urandom % 2;
    random_post(job.cmd, 1);
    if ($urandom % 3 == 0) job.cmd.ldd = job.cmd.n + 1 + $urandom % 40;
    parts = 1 + $urandom % 4;
    indirect = $urandom % 4 == 0;

    // A chain must fit the queue: at most four descriptors on the size-4 queue
    if (q == 0 && !indirect && parts > 2) parts = 2;
    gemm_post(q, job, parts, indirect, $urandom % 3 == 0 ? $urandom % 70 : 0,
              $urandom % 3 == 0 ? $urandom % 70 : 0);
    $display("[%0t] job %0d of %0d on queue %0d", $time, i + 1, jobs, q);
    wait_cycles($urandom % 2000);
  end
  finish_gemm(jobs);
endtask

// K = 1 in every transpose, at tile edges, each output format
task automatic test_top_int8_k1();
  int unsigned posted = 0;
  int unsigned shapes[4][2] = '{
      '{1, 1},
      '{abx_cfg_pkg::ARRAY_ROWS + 1, abx_cfg_pkg::ARRAY_COLS - 1},
      '{abx_cfg_pkg::SUPER_M + 3, 5},
      '{3, abx_cfg_pkg::SUPER_N + 2}
  };
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(8);
  foreach (shapes[s]) begin
    for (int t = 0; t < 4; t++) begin
      abx_job job = gemm_job($sformatf("k1_%0d_%0d", s, t), shapes[s][0], shapes[s][1], 1);
      job.cmd.a_transposed = t[0];
      job.cmd.b_transposed = t[1];
      random_post(job.cmd);
      gemm_post(t % 2, job, 1, 0, $urandom % 9, $urandom % 9);
      posted++;
    end
  end
  finish_gemm(posted);
endtask

// K of exactly one 32-cycle pass, and its neighbours, with many back-to-back passes
task automatic test_top_int8_pass_32_cycles();
  int unsigned posted = 0;
  int unsigned k_values[6] = '{32, 32, 31, 33, 16, 64};
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (k_values[i]) begin
    abx_job job = gemm_job(
        $sformatf(
            "pass32_k%0d_%0d", k_values[i], i
        ),
        3 * abx_cfg_pkg::ARRAY_ROWS + i,
        3 * abx_cfg_pkg::ARRAY_COLS + 2 * i,
        k_values[i]
    );
    job.cmd.a_transposed = i % 2;
    job.cmd.b_transposed = (i / 2) % 2;
    if (i >= 4) random_post(job.cmd);
    gemm_post(i % 2, job);
    posted++;
  end
  finish_gemm(posted);
endtask

// Edge tiles in M and N with random bytes around and between the operand rows
task automatic test_top_int8_edge_padding();
  int unsigned posted = 0;
  int unsigned rows = abx_cfg_pkg::ARRAY_ROWS;
  int unsigned cols = abx_cfg_pkg::ARRAY_COLS;
  int unsigned m_sizes[4] = '{rows - 1, rows + 1, 2 * rows + 1, abx_cfg_pkg::SUPER_M + 1};
  int unsigned n_sizes[4] = '{cols + 1, cols - 1, abx_cfg_pkg::SUPER_N + 3, 2 * cols + 1};
  int unsigned k_sizes[4] = '{7, 33, 3, abx_cfg_pkg::K_STEP + 5};
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (m_sizes[i]) begin
    abx_job job = gemm_job($sformatf("edge_pad_%0d", i), m_sizes[i], n_sizes[i], k_sizes[i]);
    job.cmd.a_transposed = i % 2;
    job.cmd.b_transposed = (i / 2) % 2;
    job.cmd.ldd = job.cmd.n + 1 + $urandom % 13;
    gemm_post(i % 2, job, 1, 0, 1 + $urandom % 37, 1 + $urandom % 37);
    posted++;
  end
  finish_gemm(posted);
endtask

// Every transpose combination on the same sizes
task automatic test_top_int8_transpose();
  int unsigned posted = 0;
  int unsigned shapes[2][3] = '{
      '{abx_cfg_pkg::ARRAY_ROWS + 5, abx_cfg_pkg::ARRAY_COLS * 2 + 3, 45},
      '{abx_cfg_pkg::SUPER_M + 2, abx_cfg_pkg::ARRAY_COLS + 1, abx_cfg_pkg::K_STEP + 9}
  };
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  foreach (shapes[s]) begin
    for (int t = 0; t < 4; t++) begin
      abx_job job = gemm_job(
          $sformatf(
              "transpose_%0d_%s%s", s, t[0] ? "at" : "an", t[1] ? "bt" : "bn"
          ),
          shapes[s][0],
          shapes[s][1],
          shapes[s][2]
      );
      job.cmd.a_transposed = t[0];
      job.cmd.b_transposed = t[1];
      if (s == 1) job.cmd.out_format = ABX_OUT_FP32;
      gemm_post(t % 2, job, 1, 0, $urandom % 11, $urandom % 11);
      posted++;
    end
  end
  finish_gemm(posted);
endtask

// Output formats with scale, bias, ReLU and clamp, special vector values included
task automatic test_top_int8_outputs();
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(16);
  for (int out = 0; out < 4; out++) begin
    for (int post = 0; post < 4; post++) begin
      abx_job job = gemm_job(
          $sformatf(
              "outputs_%0d_%0d", out, post
          ),
          abx_cfg_pkg::ARRAY_ROWS + 3,
          abx_cfg_pkg::ARRAY_COLS * 2 + 1,
          20 + 7 * post
      );
      abx_cmd cmd = job.cmd;
      cmd.out_format = out;
      if (out != ABX_OUT_INT32) begin
        cmd.scale_enable = post != 0;
        cmd.bias_enable  = post != 1;
        cmd.activation   = post % 3;
        if (cmd.activation == ABX_ACT_CLAMP) make_clamp(cmd);
        make_vectors(cmd, post == 3);
      end else if (post != 0) begin
        continue;
      end
      cmd.a_transposed = post[0];
      cmd.b_transposed = post[1];
      gemm_post(post % 2, job);
      posted++;
    end
  end
  finish_gemm(posted);
endtask

// D spread over one to eight descriptors with row gaps, slack tails and spare rows
task automatic test_top_d_multi_descriptor();
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(32);
  rings[1].setup(16);
  for (int parts = 1; parts <= 8; parts++) begin
    abx_job job = gemm_job(
        $sformatf(
            "d_parts_%0d", parts
        ),
        2 * parts + $urandom % 13,
        1 + $urandom % (2 * abx_cfg_pkg::ARRAY_COLS + 3),
        1 + $urandom % 50
    );
    int unsigned rows[$];
    abx_cmd cmd = job.cmd;
    if (parts % 2 == 0) random_post(cmd);
    cmd.ldd = cmd.n + (parts % 3) * (1 + $urandom % 9);
    place_operands(job);
    rings[parts%2].build(job, 1, parts > 5);
    random_rows(cmd.m, parts, rows);

    // The last descriptor holds more rows than are left
    if (parts % 3 == 1) rows[rows.size()-1] += 1 + $urandom % 3;
    split_d(job, rows, parts != 2);
    rings[parts%2].post_when_free(job);
    rings[parts%2].notify();
    abx_tb_report::check(!job.predicted || job.exp_code == ABX_ST_OK, $sformatf(
                         "%s: model code %0h", job.describe(), job.exp_code));
    posted++;
  end
  finish_gemm(posted);
endtask

// Jobs spanning several super-tiles in M and N and several K steps
task automatic test_top_int8_multi_super();
  int unsigned posted = 0;
  int unsigned super_m = abx_cfg_pkg::SUPER_M;
  int unsigned super_n = abx_cfg_pkg::SUPER_N;
  int unsigned k_step = abx_cfg_pkg::K_STEP;
  int unsigned shapes[3][3] = '{
      '{2 * super_m + 7, super_n + 13, 2 * k_step + 9},
      '{2 * super_m, 2 * super_n, 2 * k_step},
      '{super_m + 1, 2 * super_n + 1, 3 * k_step + 1}
  };
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(8);
  rings[1].setup(8);
  foreach (shapes[s]) begin
    abx_job job = gemm_job(
        $sformatf("multi_super_%0d", s), shapes[s][0], shapes[s][1], shapes[s][2]
    );
    job.cmd.a_transposed = s == 1;
    job.cmd.b_transposed = s == 2;
    if (s == 2) random_post(job.cmd);
    gemm_post(s % 2, job, s + 1, 0, 3 * s, 5 * s);
    posted++;
  end
  finish_gemm(posted, 4_000_000);
endtask

// A job that reads the previous job's D as its A, with the ordered bit set
task automatic test_top_ordered_dependency();
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(32);
  for (int round = 0; round < 3; round++) begin
    abx_job first = gemm_job(
        $sformatf(
            "producer_%0d", round
        ),
        2 * abx_cfg_pkg::ARRAY_ROWS + 3,
        40 + round,
        50,
        ABX_IN_INT8,
        ABX_OUT_INT8
    );
    abx_job second = gemm_job(
        $sformatf("consumer_%0d", round), first.cmd.m, 9 + round, first.cmd.n
    );
    first.cmd.scale_enable = 1;
    make_vectors(first.cmd, 0);
    first.cmd.ldd = first.cmd.n + round;
    place_operands(first);
    rings[0].build(first);
    rings[0].post(first);

    // The consumer's A is the producer's D, so the model predicts it from the producer's result
    second.cmd.ordered = 1;
    second.cmd.a_addr = first.d_addr[0];
    second.cmd.lda = first.cmd.ldd;
    rings[0].build(second);
    rings[0].post(second);
    rings[0].notify();
    posted += 2;
  end
  finish_gemm(posted);
endtask

// D descriptors past the M rows and one holding more than 65,535 rows
task automatic test_top_d_spare_descriptors();
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  for (int l = 0; l < 3; l++) begin
    abx_job job = gemm_job($sformatf("d_spare_%0d", l), 5 + l, 4, 9 + 7 * l);
    int unsigned rows[$];
    case (l)
      0: rows = '{job.cmd.m, 3};
      1: rows = '{70_000};
      default: rows = '{2, 70_000};
    endcase
    place_operands(job);
    rings[0].build(job);

    // Rows go to descriptors in chain order, so the later ones hold none of D
    split_d(job, rows, 0);
    rings[0].post_when_free(job);
    rings[0].notify();
    expect_model_code(job, ABX_ST_OK);
    posted++;
  end
  finish_gemm(posted);
endtask

// Infinite scales meet columns whose raw sum is zero, in every post-processed output
task automatic test_top_scale_inf_zero_column();
  int unsigned outputs[3] = '{ABX_OUT_FP32, ABX_OUT_INT8, ABX_OUT_E4M3};
  int unsigned posted = 0;
  build_env();
  dut_memory();
  rings[0].setup(16);
  foreach (outputs[o]) begin
    abx_job job = gemm_job($sformatf("scale_inf_%0d", o), 6 + o, 9, 17 + o, ABX_IN_INT8,
                           outputs[o]);
    abx_cmd cmd = job.cmd;
    cmd.scale_enable = 1;
    cmd.bias_enable = o != 0;
    make_vectors(cmd, 0);
    place_operands(job);

    // Columns 0 and 1 sum to zero under +inf and -inf, column 2 is finite under +inf
    for (int unsigned k = 0; k < cmd.k; k++) begin
      put_b(cmd, k, 0, 8'h00);
      put_b(cmd, k, 1, 8'h00);
      put_b(cmd, k, 2, 8'h01);
    end
    u_mem.store.write32(cmd.scale_addr + 0, FP32_POS_INF);
    u_mem.store.write32(cmd.scale_addr + 4, FP32_NEG_INF);
    u_mem.store.write32(cmd.scale_addr + 8, FP32_POS_INF);
    rings[0].build(job);
    rings[0].post_when_free(job);
    rings[0].notify();
    expect_model_code(job, ABX_ST_OK);
    posted++;
  end
  finish_gemm(posted);
endtask
