// Tile sequencer testbench

module tb_seq;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int LB = LINE_BYTES;
  localparam int MAX_SAMPLES = 2_000_000;
  localparam int ABORT_LIMIT = 200_000;

  // Load kinds in the order of ld_kind_e
  localparam int K_A = 0;
  localparam int K_B = 1;
  localparam int K_BIAS = 2;
  localparam int K_SCALE = 3;
  localparam int K_MX_A = 4;
  localparam int K_MX_B = 5;

  // Pass states of one tile over one K step
  localparam int P_NONE = 0;
  localparam int P_OUT = 1;
  localparam int P_WAIT = 2;
  localparam int P_GOOD = 3;
  localparam int P_FAIL = 4;

  logic                      clk;
  logic                      rst_n;
  logic     [NUM_QUEUES-1:0] disp_valid;
  ctx_t     [NUM_QUEUES-1:0] disp_ctx;
  logic     [NUM_QUEUES-1:0] disp_take;
  job_t     [   NUM_CTX-1:0] job_table;
  logic                      ld_valid;
  logic                      ld_ready;
  ld_req_t                   ld;
  logic                      ld_done_valid;
  logic     [  LD_TAG_W-1:0] ld_done_tag;
  logic                      pass_valid;
  logic                      feed_ready;
  logic                      acc_ready;
  pass_t                     pass;
  logic                      pass_done_valid;
  logic     [ PASS_ID_W-1:0] pass_done_id;
  logic                      pass_done_bad;
  logic                      stored_valid;
  ctx_t                      stored_ctx;
  logic                      vec_release_valid;
  logic                      vec_release_half;
  logic     [   NUM_CTX-1:0] ctx_abort;
  logic     [   NUM_CTX-1:0] ctx_read_shown;
  logic     [   NUM_CTX-1:0] ctx_idle;
  logic     [   NUM_CTX-1:0] ctx_run;
  logic     [   NUM_CTX-1:0] ctx_retry;
  logic                      err_valid;
  job_err_t                  err;

  abx_seq u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_disp_valid       (disp_valid),
      .i_disp_ctx         (disp_ctx),
      .o_disp_take        (disp_take),
      .i_job              (job_table),
      .o_ld_valid         (ld_valid),
      .i_ld_ready         (ld_ready),
      .o_ld               (ld),
      .i_ld_done_valid    (ld_done_valid),
      .i_ld_done_tag      (ld_done_tag),
      .o_pass_valid       (pass_valid),
      .i_feed_ready       (feed_ready),
      .i_acc_ready        (acc_ready),
      .o_pass             (pass),
      .i_pass_done_valid  (pass_done_valid),
      .i_pass_done_id     (pass_done_id),
      .i_pass_done_bad    (pass_done_bad),
      .i_stored_valid     (stored_valid),
      .i_stored_ctx       (stored_ctx),
      .i_vec_release_valid(vec_release_valid),
      .i_vec_release_half (vec_release_half),
      .i_ctx_abort        (ctx_abort),
      .i_ctx_read_shown   (ctx_read_shown),
      .o_ctx_idle         (ctx_idle),
      .o_ctx_run          (ctx_run),
      .o_ctx_retry        (ctx_retry),
      .o_err_valid        (err_valid),
      .o_err              (err)
  );

  // One job as the driver posts it, with what the checkers learn about it
  class Job;
    int idx;
    int queue;
    int m;
    int n;
    int k;
    int fmt;
    bit trans_a;
    bit trans_b;
    bit bias_en;
    bit scale_en;
    bit ordered;
    longint unsigned lda;
    longint unsigned ldb;
    longint unsigned a_addr;
    longint unsigned b_addr;
    longint unsigned bias_addr;
    longint unsigned scale_addr;
    int ctx = -1;
    int alloc_s = -1;
    int take_s = -1;
    int first_req_s = -1;
    int first_read_s = -1;
    int run_start_s = -1;
    int stored_s = -1;
    int release_s = -1;
    int abort_s = -1;
    int abort_plan = -1;
    int stored_due = -1;
    bit taken;
    bit aborted;
    bit released;
    bit failed;
    int loads_left[string];
    int load_ident[string][3];
    int loads_total;
    int steps[string];
    int steps_total;
    int steps_good;
    int normals;
    int retries;
    int retry_pulses;
    int errors_expected;
    int errors_seen;
    int ld_present;
    int ld_done;
    int ld_done_snap;
    int pass_present;
    int pass_final;
    int pass_final_snap;
    int last_ks[string];
    int run_cycles;
    int pause_cycles;
    int first_pass_s = -1;
    int feed_cycles;
    int feed_end_s = -1;
    int halt_s = -1;
    int last_final_s = -1;
    int last_pass_s = -1;

    function bit four();
      return fmt == FMT_INT4 || fmt == FMT_MXFP4;
    endfunction
  endclass

  // Array cycles of one pass: one K index a cycle in INT8 and E4M3, one K pair a cycle in
  // INT4 and MXFP4, INT passes at least 32 cycles, FP passes in whole 32-element blocks
  function automatic int feed_len(fmt_in_e fmt, int k_len);
    case (fmt)
      FMT_INT4: return (k_len + 1) / 2 < 32 ? 32 : (k_len + 1) / 2;
      FMT_E4M3: return ((k_len + 31) / 32) * 32;
      FMT_MXFP4: return ((k_len + 31) / 32) * 16;
      default: return k_len < 32 ? 32 : k_len;
    endcase
  endfunction

  // A pass as the feeder and accumulator see it
  class PassRec;
    Job job;
    string key;
    pass_t pass;
    int half;
    int group_ks;
    int band;
    bit bad;
    bit accepted;
  endclass

  Job jobs[$];
  Job queue_jobs[NUM_QUEUES][$];
  Job ctx_job[NUM_CTX];
  PassRec pass_by_id[int];
  PassRec waiting[string];
  Job ld_by_tag[int];
  int ld_kind_by_tag[int];
  int ld_half_by_tag[int];
  int ld_ident_by_tag[int][3];
  string slot_owner[TILES];

  // Scratchpad regions: state, job, identity
  int region_state[6][2];
  Job region_job[6][2];
  int region_ident[6][2][3];

  // Scheduled answers
  typedef struct {
    int due;
    int tag;
  } ld_event_t;
  typedef struct {
    int due;
    int id;
    bit bad;
  } pass_event_t;
  ld_event_t ld_events[$];
  ld_event_t ar_events[$];
  int ar_shown_s[int];
  pass_event_t pass_events[$];

  // Test knobs
  string test_name;
  int seed;
  int num_jobs;
  int p_ld_ready;
  int p_feed_ready;
  int p_acc_ready;
  int p_bad;
  int p_abort;
  int p_ordered;
  int p_vec;
  int ld_lat_min;
  int ld_lat_max;
  int pass_lat_min;
  int pass_lat_max;
  int max_m;
  int max_n;
  int max_k;
  bit perf_mode;
  bit queue_resets;

  // Progress and results
  int sample;
  int errors;
  int last_take_queue;
  bit prev_ld_valid;
  bit prev_ld_accept;
  ld_req_t prev_ld;
  bit prev_pass_valid;
  bit prev_pass_accept;
  pass_t prev_pass;
  string cur_group;
  int group_next[string];
  int group_total[string];
  int group_cols[string];
  bit psa_prev[NUM_CTX];
  bit busy_prev[NUM_CTX];
  bit other_prev[NUM_CTX];
  int abort_since[NUM_CTX];
  int err_abort_due[NUM_CTX];
  int release_due[NUM_CTX];
  int feed_busy_until;
  int rd_busy_until;
  int feed_idle_between;
  int jobs_finished;
  int pauses_seen;
  int retries_total;
  int mid_band_retries;
  int band_count;
  int band_of[string];
  int band_hold_cycles;
  int st_good[string];
  int vec_release_due[2];
  Job vec_release_job[2];
  int releases_total;
  int errs_total;
  int aborts_total;
  int reads_after_abort;

  // Report a failed check
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR s=%0d: %s", sample, msg);
    end
    if (errors == 1 && $test$plusargs("dump")) dump();
  endfunction

  function automatic void dump();
    foreach (jobs[i]) begin
      Job job;
      job = jobs[i];
      $display(
          "  job %0d q%0d ctx %0d alloc %0d take %0d first_req %0d stored %0d rel %0d abort %0d ld %0d/%0d pass %0d/%0d good %0d/%0d",
          job.idx, job.queue, job.ctx, job.alloc_s, job.take_s, job.first_req_s, job.stored_s,
          job.release_s, job.abort_s, job.ld_done, job.ld_present, job.pass_final,
          job.pass_present, job.steps_good, job.steps_total);
    end
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Independent model of the loop nest: every load and every pass a job needs
  function automatic void plan_job(Job job);
    longint unsigned lda_bytes;
    longint unsigned ldb_bytes;
    longint unsigned scale_a;
    longint unsigned scale_b;
    bit four;
    four = job.four();
    lda_bytes = four ? job.lda / 2 : job.lda;
    ldb_bytes = four ? job.ldb / 2 : job.ldb;
    scale_a = job.a_addr + longint'(job.trans_a ? job.k : job.m) * lda_bytes;
    scale_b = job.b_addr + longint'(job.trans_b ? job.n : job.k) * ldb_bytes;
    job.loads_total = 0;
    job.steps_total = 0;
    for (int m0 = 0; m0 < job.m; m0 += SUPER_M) begin
      for (int n0 = 0; n0 < job.n; n0 += SUPER_N) begin
        int rows;
        int cols;
        rows = min_int(SUPER_M, job.m - m0);
        cols = min_int(SUPER_N, job.n - n0);
        if (job.bias_en) begin
          add_load(job, K_BIAS, job.bias_addr + longint'(n0) * 4, 0, cols * 4, 1, 0, n0, 0, 0);
        end
        if (job.scale_en) begin
          add_load(job, K_SCALE, job.scale_addr + longint'(n0) * 4, 0, cols * 4, 1, 0, n0, 0, 0);
        end
        for (int k0 = 0; k0 < job.k; k0 += K_STEP) begin
          int k_len;
          int k_bytes;
          int kb0;
          int kb_len;
          k_len = min_int(K_STEP, job.k - k0);
          k_bytes = four ? (k_len + 1) / 2 : k_len;
          kb0 = k0 / 32;
          kb_len = ceil_div(k_len, 32);
          if (!job.trans_a) begin
            add_load(job, K_A, job.a_addr + longint'(m0) * lda_bytes + (four ? k0 / 2 : k0),
                     lda_bytes, k_bytes, rows, A_PITCH_NT, m0, k0, 0);
          end else begin
            add_load(job, K_A, job.a_addr + longint'(k0) * lda_bytes + (four ? m0 / 2 : m0),
                     lda_bytes, four ? (rows + 1) / 2 : rows, k_len, A_PITCH_T, m0, k0, 0);
          end
          if (job.trans_b) begin
            add_load(job, K_B, job.b_addr + longint'(n0) * ldb_bytes + (four ? k0 / 2 : k0),
                     ldb_bytes, k_bytes, cols, B_PITCH_T, n0, k0, 0);
          end else begin
            add_load(job, K_B, job.b_addr + longint'(k0) * ldb_bytes + (four ? n0 / 2 : n0),
                     ldb_bytes, four ? (cols + 1) / 2 : cols, k_len, B_PITCH_NT, n0, k0, 0);
          end
          if (job.fmt == FMT_MXFP4) begin
            // Scale rows along K are ceil(ld / 32) apart, rows across K ld apart
            if (!job.trans_a) begin
              add_load(job, K_MX_A, scale_a + longint'(m0) * ceil_div(job.lda, 32) + kb0, ceil_div(
                       job.lda, 32), kb_len, rows, MX_PITCH_NT, m0, k0, 0);
            end else begin
              add_load(job, K_MX_A, scale_a + longint'(kb0) * job.lda + m0, job.lda, rows, kb_len,
                       MX_PITCH_A_T, m0, k0, 0);
            end
            if (job.trans_b) begin
              add_load(job, K_MX_B, scale_b + longint'(n0) * ceil_div(job.ldb, 32) + kb0, ceil_div(
                       job.ldb, 32), kb_len, cols, MX_PITCH_NT, n0, k0, 0);
            end else begin
              add_load(job, K_MX_B, scale_b + longint'(kb0) * job.ldb + n0, job.ldb, cols, kb_len,
                       MX_PITCH_B_T, n0, k0, 0);
            end
          end
          for (int tm = 0; tm < ceil_div(rows, ARRAY_ROWS); tm++) begin
            for (int tn = 0; tn < ceil_div(cols, ARRAY_COLS); tn++) begin
              job.steps[step_key(m0+tm*ARRAY_ROWS, n0+tn*ARRAY_COLS, k0/K_STEP)] = P_NONE;
              job.steps_total++;
            end
          end
        end
      end
    end
  endfunction

  function automatic string load_key(int kind, longint unsigned addr, longint unsigned stride,
                                     int row_bytes, int rows, int pitch);
    // Vector rows have no stride or pitch to compare
    if (kind == K_BIAS || kind == K_SCALE) begin
      stride = 0;
      pitch  = 0;
    end
    return $sformatf("%0d:%h:%h:%0d:%0d:%0d", kind, addr, stride, row_bytes, rows, pitch);
  endfunction

  function automatic void add_load(Job job, int kind, longint unsigned addr,
                                   longint unsigned stride, int row_bytes, int rows, int pitch,
                                   int outer0, int k0, int unused);
    string key;
    key = load_key(kind, addr, stride, row_bytes, rows, pitch);
    if (job.loads_left.exists(key)) begin
      job.loads_left[key]++;
    end else begin
      job.loads_left[key] = 1;
    end
    job.load_ident[key][0] = outer0;
    job.load_ident[key][1] = k0;
    job.load_ident[key][2] = unused;
    job.loads_total++;
  endfunction

  function automatic string step_key(int m, int n, int ks);
    return $sformatf("%0d,%0d,%0d", m, n, ks);
  endfunction

  // Random legal job
  function automatic Job make_job(int idx, int queue);
    Job job;
    int fmts;
    job = new();
    job.idx = idx;
    job.queue = queue;
    fmts = FP_ENABLE ? 4 : 2;
    job.fmt = $urandom_range(fmts - 1);
    job.m = chance(20) ? rand_range(1, 4) : rand_range(1, max_m);
    job.n = chance(20) ? rand_range(1, 4) : rand_range(1, max_n);
    job.k = chance(20) ? rand_range(1, 40) : rand_range(1, max_k);
    job.trans_a = chance(50);
    job.trans_b = chance(50);
    job.bias_en = chance(p_vec);
    job.scale_en = chance(p_vec);
    job.ordered = chance(p_ordered);
    job.lda = (job.trans_a ? job.m : job.k) + (chance(50) ? 0 : rand_range(1, 300));
    job.ldb = (job.trans_b ? job.k : job.n) + (chance(50) ? 0 : rand_range(1, 300));
    if (job.four()) begin
      job.lda += job.lda % 2;
      job.ldb += job.ldb % 2;
    end
    job.a_addr = random_addr();
    job.b_addr = random_addr();
    job.bias_addr = random_addr();
    job.scale_addr = random_addr();
    plan_job(job);
    return job;
  endfunction

  // Addresses near 4 GiB and 2^48 boundaries catch carries in the walkers
  function automatic longint unsigned random_addr();
    longint unsigned high;
    longint unsigned low;
    case ($urandom_range(
        3
    ))
      0: return longint'($urandom_range(32'h000f_ffff));
      1: high = 64'h0000_0001_0000_0000;
      2: high = 64'h0001_0000_0000_0000;
      default: high = {$urandom, 32'h0};
    endcase
    low = longint'($urandom_range(32'h0000_7fff));
    return high - low;
  endfunction

  function automatic job_t job_entry(Job job);
    job_t entry;
    entry = '0;
    entry.qid = qid_t'(job.queue);
    entry.head = 16'(job.idx);
    entry.cmd.m = 16'(job.m);
    entry.cmd.n = 16'(job.n);
    entry.cmd.k = 16'(job.k);
    entry.cmd.fmt.in_fmt = fmt_in_e'(job.fmt);
    entry.cmd.fmt.trans_a = job.trans_a;
    entry.cmd.fmt.trans_b = job.trans_b;
    entry.cmd.fmt.out_fmt = OUT_FP32;
    entry.cmd.fmt.bias_en = job.bias_en;
    entry.cmd.fmt.scale_en = job.scale_en;
    entry.cmd.fmt.ordered = job.ordered;
    entry.cmd.lda = 32'(job.lda);
    entry.cmd.ldb = 32'(job.ldb);
    entry.cmd.a_addr = job.a_addr;
    entry.cmd.b_addr = job.b_addr;
    entry.cmd.bias_addr = job.bias_addr;
    entry.cmd.scale_addr = job.scale_addr;
    return entry;
  endfunction

  // Region of a load kind and half
  function automatic int region_base(int kind, int half);
    case (kind)
      K_A: return A_BASE + half * PANEL_A_LINES;
      K_B: return B_BASE + half * PANEL_B_LINES;
      K_BIAS: return VEC_BASE + half * 2 * VEC_LINES;
      K_SCALE: return VEC_BASE + half * 2 * VEC_LINES + VEC_LINES;
      K_MX_A: return MX_BASE + half * MX_HALF_LINES;
      default: return MX_BASE + half * MX_HALF_LINES + MX_A_LINES;
    endcase
  endfunction

  function automatic int region_lines(int kind);
    case (kind)
      K_A: return PANEL_A_LINES;
      K_B: return PANEL_B_LINES;
      K_BIAS, K_SCALE: return VEC_LINES;
      K_MX_A: return MX_A_LINES;
      default: return MX_B_LINES;
    endcase
  endfunction

  // A pass in flight reads the panel half or vector half
  function automatic bit region_in_use(int kind, int half);
    if ((kind == K_BIAS || kind == K_SCALE) && vec_release_job[half] != null) return 1'b1;
    foreach (pass_by_id[id]) begin
      if (pass_uses(pass_by_id[id], kind, half)) return 1'b1;
    end
    foreach (waiting[key]) begin
      if (pass_uses(waiting[key], kind, half)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit pass_uses(PassRec rec, int kind, int half);
    if (kind == K_BIAS || kind == K_SCALE) begin
      return rec.pass.last_k && int'(rec.pass.vec_half) == half &&
          ((kind == K_BIAS) ? rec.job.bias_en : rec.job.scale_en);
    end
    return rec.half == half;
  endfunction

  // Check a load request when it first appears
  function automatic void check_load(ld_req_t req);
    Job job;
    string key;
    int kind;
    int half;
    int base;
    int lines_per_row;
    int last_line;
    kind = int'(req.kind);
    job  = ctx_job[req.ctx];
    if (job == null || !job.taken || job.released) begin
      fail($sformatf("load for context %0d without a job", req.ctx));
      return;
    end
    if (job.abort_s >= 0 && job.abort_s < sample) begin
      fail($sformatf("job %0d load issued after its abort", job.idx));
    end
    if (job.halt_s >= 0 && job.halt_s + 1 < sample) begin
      fail($sformatf("job %0d load issued after its second mismatch", job.idx));
    end
    if (int'(req.qid) != job.queue)
      fail($sformatf("job %0d load with queue %0d", job.idx, req.qid));
    if (ld_by_tag.exists(int'(req.tag))) fail($sformatf("load tag %0d reused while out", req.tag));
    if (job.first_req_s < 0) job.first_req_s = sample;

    // Expected request of the loop nest
    key = load_key(kind, req.addr, 64'(req.stride), int'(req.row_bytes), int'(req.rows),
                   int'(req.dst_pitch));
    if (!job.loads_left.exists(key) || job.loads_left[key] == 0) begin
      fail($sformatf("job %0d unexpected load %s", job.idx, key));
      return;
    end
    job.loads_left[key]--;

    // Region fit
    half = -1;
    for (int h = 0; h < 2; h++) begin
      if (int'(req.dst) == region_base(kind, h)) half = h;
    end
    if (half < 0) begin
      fail($sformatf("load kind %0d to line %0d, not a region base", kind, req.dst));
      return;
    end
    base = region_base(kind, half);
    lines_per_row = ceil_div(int'(req.row_bytes), LB);
    last_line = int'(req.dst) + (int'(req.rows) - 1) * int'(req.dst_pitch) + lines_per_row - 1;
    if (last_line >= base + region_lines(kind)) begin
      fail($sformatf("load kind %0d overruns its region: last line %0d", kind, last_line));
    end
    if (req.rows > 1 && lines_per_row > int'(req.dst_pitch)) begin
      fail($sformatf(
           "load kind %0d rows overlap: %0d lines a row, pitch %0d",
           kind,
           lines_per_row,
           req.dst_pitch
           ));
    end

    // Never into a region being read or loaded
    if (region_in_use(kind, half))
      fail($sformatf("load kind %0d into half %0d in use", kind, half));
    if (region_state[kind][half] == 1)
      fail($sformatf("load kind %0d into half %0d loading", kind, half));
    region_state[kind][half] = 1;
    region_job[kind][half] = job;
    region_ident[kind][half][0] = job.load_ident[key][0];
    region_ident[kind][half][1] = job.load_ident[key][1];
    ld_by_tag[int'(req.tag)] = job;
    ld_kind_by_tag[int'(req.tag)] = kind;
    ld_half_by_tag[int'(req.tag)] = half;
    job.ld_present++;
  endfunction

  // Check that a region holds the expected slice
  function automatic void check_region(Job job, int kind, int half, int outer0, int k0,
                                       string what);
    if (region_state[kind][half] != 2 || region_job[kind][half] != job ||
        region_ident[kind][half][0] != outer0 || region_ident[kind][half][1] != k0) begin
      fail($sformatf(
           "job %0d pass reads %s half %0d not loaded with (%0d,%0d): state %0d (%0d,%0d)",
           job.idx,
           what,
           half,
           outer0,
           k0,
           region_state[kind][half],
           region_ident[kind][half][0],
           region_ident[kind][half][1]
           ));
    end
  endfunction

  // Check a pass when it first appears
  function automatic void check_pass(pass_t p);
    Job job;
    PassRec rec;
    pass_t expect_pass;
    int half;
    int k0;
    int ks;
    int m;
    int n;
    int rows;
    int cols;
    int st_rows;
    int st_cols;
    int band;
    string key;
    string group;
    job = ctx_job[p.ctx];
    if (job == null || !job.taken || job.released) begin
      fail($sformatf("pass for context %0d without a job", p.ctx));
      return;
    end
    if (job.abort_s >= 0 && job.abort_s < sample) begin
      fail($sformatf("job %0d pass issued after its abort", job.idx));
    end
    if (job.halt_s >= 0 && job.halt_s + 1 < sample) begin
      fail($sformatf("job %0d pass issued after its second mismatch", job.idx));
    end
    if (pass_by_id.exists(int'(p.id))) fail($sformatf("pass id %0d reused while out", p.id));
    job.pass_present++;
    if ($test$plusargs("ptrace")) begin
      $display(
          "s=%0d pass id %0d job %0d m %0d n %0d tile %0d half %0d retry %0d first %0d last %0d abort %0d",
          sample, p.id, job.idx, int'(p.m0) + int'(p.tile_m), int'(p.n0) + int'(p.tile_n), p.tile,
          p.a_base != A_BASE, p.retry, p.first_k, p.last_k, ctx_abort[job.ctx]);
    end
    if (job.first_pass_s < 0) job.first_pass_s = sample;
    job.last_pass_s = sample;

    // Panel half and its K step
    half = (int'(p.a_base) == A_BASE + PANEL_A_LINES) ? 1 : 0;
    if (int'(p.a_base) != A_BASE + half * PANEL_A_LINES) fail("pass a_base not a half base");
    if (int'(p.b_base) != B_BASE + half * PANEL_B_LINES) fail("pass b_base not its half");
    if (int'(p.mx_a_base) != MX_BASE + half * MX_HALF_LINES) fail("pass mx_a_base not its half");
    if (int'(p.mx_b_base) != MX_BASE + half * MX_HALF_LINES + MX_A_LINES) begin
      fail("pass mx_b_base not its half");
    end
    k0 = region_ident[K_A][half][1];
    ks = k0 / K_STEP;
    if (int'(p.m0) % SUPER_M != 0 || int'(p.n0) % SUPER_N != 0) fail("pass origin off the grid");
    check_region(job, K_A, half, int'(p.m0), k0, "A");
    check_region(job, K_B, half, int'(p.n0), k0, "B");
    if (job.fmt == FMT_MXFP4) begin
      check_region(job, K_MX_A, half, int'(p.m0), k0, "MX A");
      check_region(job, K_MX_B, half, int'(p.n0), k0, "MX B");
    end
    if (p.last_k && job.bias_en) check_region(job, K_BIAS, int'(p.vec_half), int'(p.n0), 0, "bias");
    if (p.last_k && job.scale_en) begin
      check_region(job, K_SCALE, int'(p.vec_half), int'(p.n0), 0, "scale");
    end

    // Fields from the loop nest
    m = int'(p.m0) + int'(p.tile_m);
    n = int'(p.n0) + int'(p.tile_n);
    st_rows = min_int(SUPER_M, job.m - int'(p.m0));
    st_cols = min_int(SUPER_N, job.n - int'(p.n0));
    rows = min_int(ARRAY_ROWS, job.m - m);
    cols = min_int(ARRAY_COLS, job.n - n);
    expect_pass = p;
    expect_pass.fmt = fmt_in_e'(job.fmt);
    expect_pass.trans_a = job.trans_a;
    expect_pass.trans_b = job.trans_b;
    expect_pass.k_len = KSTEP_W'(min_int(K_STEP, job.k - k0));
    expect_pass.rows = (ROW_W + 1)'(rows);
    expect_pass.cols = (COL_W + 1)'(cols);
    expect_pass.tile = TILE_W'((int'(p.tile_m) / ARRAY_ROWS) * TILES_N + int'(p.tile_n) / ARRAY_COLS);
    expect_pass.first_k = (k0 == 0);
    expect_pass.last_k = (k0 + K_STEP >= job.k);
    expect_pass.rb_last = expect_pass.last_k && (int'(p.tile_n) + ARRAY_COLS >= st_cols);
    if (int'(p.tile_m) % ARRAY_ROWS != 0 || int'(p.tile_n) % ARRAY_COLS != 0 ||
        int'(p.tile_m) >= st_rows || int'(p.tile_n) >= st_cols) begin
      fail($sformatf("job %0d tile (%0d,%0d) off the super-tile", job.idx, p.tile_m, p.tile_n));
      return;
    end
    key = step_key(m, n, ks);
    if (!job.steps.exists(key)) begin
      fail($sformatf("job %0d pass %s not in the loop nest", job.idx, key));
      return;
    end

    if (!p.retry) begin
      // Once per tile and K step, after the previous K step is done
      if (job.steps[key] != P_NONE) fail($sformatf("job %0d pass %s issued twice", job.idx, key));
      if (ks > 0 && job.steps[step_key(
              m, n, ks-1
          )] != P_GOOD && !(job.steps[step_key(
              m, n, ks-1
          )] == P_FAIL && job.halt_s + 1 == sample)) begin
        fail($sformatf("job %0d pass %s before K step %0d was done", job.idx, key, ks - 1));
      end
      if (slot_owner[int'(p.tile)] != "") begin
        fail($sformatf(
             "job %0d pass %s on tile slot %0d held by %s",
             job.idx,
             key,
             p.tile,
             slot_owner[int'(p.tile)]
             ));
      end
      job.normals++;
      expect_pass.job_last = (job.normals == job.steps_total);

      // Row-block order inside a K step, K steps in order, groups contiguous
      group = $sformatf("%0d:%0d,%0d:%0d", job.idx, p.m0, p.n0, ks);
      if (group != cur_group) begin
        string tile_key;
        if (cur_group != "" && group_next[cur_group] != group_total[cur_group]) begin
          Job prev;
          int prev_idx;
          void'($sscanf(cur_group, "%d:", prev_idx));
          prev = jobs[prev_idx];
          if (!prev.aborted) fail($sformatf("group %s left before it was complete", cur_group));
        end
        if (group_next.exists(group)) fail($sformatf("group %s started twice", group));
        tile_key = $sformatf("%0d,%0d", p.m0, p.n0);
        if (job.last_ks.exists(tile_key) ? job.last_ks[tile_key] != ks - 1 : ks != 0) begin
          fail($sformatf("job %0d super-tile %s K step %0d out of order", job.idx, tile_key, ks));
        end
        job.last_ks[tile_key] = ks;
        group_next[group] = 0;
        group_total[group] = ceil_div(st_rows, ARRAY_ROWS) * ceil_div(st_cols, ARRAY_COLS);
        group_cols[group] = ceil_div(st_cols, ARRAY_COLS);
        cur_group = group;
      end
      if (int'(p.tile_m) / ARRAY_ROWS * group_cols[group] + int'(p.tile_n) / ARRAY_COLS !=
          group_next[group]) begin
        fail($sformatf("job %0d pass %s out of row-block order", job.idx, key));
      end
      group_next[group]++;
      job.steps[key] = P_OUT;
      slot_owner[int'(p.tile)] = $sformatf("%0d:%s", job.idx, key);
    end else begin
      // A retry repeats a pass that came back bad
      if (!waiting.exists($sformatf("%0d:%s", job.idx, key))) begin
        fail($sformatf("job %0d retry %s without a bad pass", job.idx, key));
        return;
      end
      rec = waiting[$sformatf("%0d:%s", job.idx, key)];
      expect_pass = rec.pass;
      expect_pass.id = p.id;
      expect_pass.retry = 1'b1;
      waiting.delete($sformatf("%0d:%s", job.idx, key));
      job.pass_final++;
      job.steps[key] = P_OUT;
      job.retries++;
      retries_total++;
    end

    if (p != expect_pass) begin
      fail($sformatf("job %0d pass %s fields\n  got  %p\n  want %p", job.idx, key, p, expect_pass));
    end

    // Row bands of the last K step in issue order; a band starts only when no pass two bands
    // back is out, so post-processing meets a retried tile with at most one later band
    band = 0;
    if (p.last_k) begin
      string band_key;
      band_key = $sformatf("%0d:%0d,%0d:%0d", job.idx, p.m0, p.n0, p.tile_m);
      if (!band_of.exists(band_key)) begin
        if (p.retry) fail($sformatf("job %0d retry %s opens a band", job.idx, key));
        band_count++;
        band_of[band_key] = band_count;
      end
      band = band_of[band_key];
      if (!p.retry) begin
        foreach (pass_by_id[id]) begin
          if (pass_by_id[id].pass.last_k && pass_by_id[id].band <= band - 2) begin
            fail($sformatf(
                 "job %0d pass %s of band %0d while band %0d has a pass out",
                 job.idx,
                 key,
                 band,
                 pass_by_id[id].band
                 ));
          end
        end
        foreach (waiting[w]) begin
          if (waiting[w].pass.last_k && waiting[w].band <= band - 2) begin
            fail($sformatf(
                 "job %0d pass %s of band %0d while band %0d waits for a retry",
                 job.idx,
                 key,
                 band,
                 waiting[w].band
                 ));
          end
        end
      end else if (int'(p.tile_n) + ARRAY_COLS < st_cols) begin
        mid_band_retries++;
      end
    end
    rec = new();
    rec.job = job;
    rec.key = key;
    rec.pass = p;
    rec.half = half;
    rec.group_ks = ks;
    rec.band = band;
    pass_by_id[int'(p.id)] = rec;
  endfunction

  // A job stops at its abort or one cycle after its second mismatch
  function automatic bit halted(Job job);
    return ctx_abort[job.ctx] || (job.halt_s >= 0 && job.halt_s < sample);
  endfunction

  // Drop a job's retries once it is aborted, the sequencer will not issue them
  function automatic void abort_job(Job job);
    for (int half = 0; half < 2; half++) begin
      if (vec_release_job[half] == job) vec_release_job[half] = null;
    end
    if (job.abort_s >= 0) return;
    job.abort_s = sample;
    job.aborted = 1'b1;
    aborts_total++;
    drop_retries(job);
  endfunction

  function automatic void drop_retries(Job job);
    string keys[$];
    foreach (waiting[key]) begin
      if (waiting[key].job == job) keys.push_back(key);
    end
    foreach (keys[i]) begin
      PassRec rec;
      rec = waiting[keys[i]];
      slot_owner[int'(rec.pass.tile)] = "";
      rec.job.pass_final++;
      waiting.delete(keys[i]);
    end
  endfunction

  // Drive one cycle of inputs
  task automatic drive();
    // Snapshot answers the design has consumed
    foreach (jobs[i]) begin
      jobs[i].ld_done_snap = jobs[i].ld_done;
      jobs[i].pass_final_snap = jobs[i].pass_final;
      if (jobs[i].halt_s >= 0 && jobs[i].halt_s + 2 == sample) drop_retries(jobs[i]);
    end

    // Ring: allocate contexts and offer the oldest job of each queue
    if (chance(perf_mode ? 100 : 10)) begin
      int queue;
      queue = $urandom_range(NUM_QUEUES - 1);
      allocate(queue);
    end
    disp_valid = '0;
    disp_ctx   = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      foreach (queue_jobs[queue][i]) begin
        Job job;
        job = queue_jobs[queue][i];
        if (job.ctx >= 0 && !job.taken && !job.aborted && !job.released) begin
          disp_valid[queue] = 1'b1;
          disp_ctx[queue]   = ctx_t'(job.ctx);
          break;
        end
        if (job.ctx < 0) break;
      end
    end

    // Read engine: the first read of each accepted load shows at the port, one read a cycle
    ld_ready = perf_mode ? 1'b1 : chance(p_ld_ready);
    ctx_read_shown = '0;
    begin
      int pick;
      pick = -1;
      foreach (ar_events[i]) begin
        if (ar_events[i].due <= sample && (pick < 0 || ar_events[i].due < ar_events[pick].due)) begin
          pick = i;
        end
      end
      if (pick >= 0 && (perf_mode || chance(70))) begin
        int tag;
        int ctx;
        Job job;
        tag = ar_events[pick].tag;
        ar_events.delete(pick);
        job = ld_by_tag[tag];
        ctx = job.ctx;
        ar_shown_s[tag] = sample;

        // Reads of a stopped job still show for two cycles after its abort
        if (!ctx_abort[ctx] || sample <= abort_since[ctx] + 2) begin
          ctx_read_shown[ctx] = 1'b1;
          if (ctx_abort[ctx]) reads_after_abort++;
          if (job.first_read_s < 0 && !ctx_abort[ctx]) job.first_read_s = sample;
          if ($test$plusargs("trace")) $display("s=%0d read of tag %0d shows", sample, tag);
        end
      end
    end

    // Read engine: a load completes once its first read has shown
    ld_done_valid = 1'b0;
    ld_done_tag = '0;
    begin
      int pick;
      pick = -1;
      foreach (ld_events[i]) begin
        if (ld_events[i].due <= sample && ar_shown_s.exists(ld_events[i].tag) &&
            ar_shown_s[ld_events[i].tag] < sample && (pick < 0 || chance(30))) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        int tag;
        Job job;
        tag = ld_events[pick].tag;
        ld_events.delete(pick);
        job = ld_by_tag[tag];
        ld_done_valid = 1'b1;
        ld_done_tag = LD_TAG_W'(tag);
        if ($test$plusargs("trace")) $display("s=%0d load done tag %0d", sample, tag);
        region_state[ld_kind_by_tag[tag]][ld_half_by_tag[tag]] = 2;
        job.ld_done++;
        ld_by_tag.delete(tag);
        ar_shown_s.delete(tag);
      end
    end

    // Feeder and accumulator
    if (perf_mode) begin
      feed_ready = (sample >= feed_busy_until);
      acc_ready  = 1'b1;
    end else begin
      feed_ready = chance(p_feed_ready);
      acc_ready  = chance(p_acc_ready);
    end
    pass_done_valid = 1'b0;
    pass_done_id = '0;
    pass_done_bad = 1'b0;
    begin
      int pick;
      pick = -1;
      foreach (pass_events[i]) begin
        if (pass_events[i].due <= sample && (pick < 0 || chance(20))) pick = i;
      end
      if (pick >= 0) begin
        pass_event_t event_now;
        event_now = pass_events[pick];
        pass_events.delete(pick);
        pass_done_valid = 1'b1;
        pass_done_id = PASS_ID_W'(event_now.id);
        pass_done_bad = event_now.bad;
        answer_pass(event_now.id, event_now.bad);
      end
    end

    // Store engine: a finished job is stored after a while
    stored_valid = 1'b0;
    stored_ctx   = '0;
    foreach (jobs[i]) begin
      Job job;
      job = jobs[i];
      // The store ends after post-processing has released the job's vector halves
      if (job.taken && !job.aborted && job.stored_s < 0 && job.stored_due >= 0 &&
          job.stored_due <= sample && !stored_valid && vec_release_job[0] != job &&
          vec_release_job[1] != job) begin
        stored_valid = 1'b1;
        stored_ctx = ctx_t'(job.ctx);
        job.stored_s = sample;
        release_due[job.ctx] = sample + rand_range(2, 6);
      end
    end

    // Post-processing: release vector halves when due
    vec_release_valid = 1'b0;
    vec_release_half  = 1'b0;
    for (int half = 0; half < 2; half++) begin
      Job job;
      job = vec_release_job[half];
      if (job != null && job.halt_s >= 0 && job.halt_s < sample) begin
        vec_release_job[half] = null;
        job = null;
      end
      if (job != null && vec_release_due[half] <= sample && !vec_release_valid &&
          !ctx_abort[job.ctx] && !(job.halt_s >= 0 && job.halt_s < sample)) begin
        vec_release_valid = 1'b1;
        vec_release_half = half[0];
        vec_release_job[half] = null;
        releases_total++;
      end
    end

    // Error and abort handling, then release
    drive_aborts();
  endtask

  // Allocate the next job of a queue to a free context
  function automatic void allocate(int queue);
    int active;
    int free_ctx[$];
    Job next;
    active = 0;
    next   = null;
    foreach (queue_jobs[queue][i]) begin
      if (queue_jobs[queue][i].ctx >= 0 && !queue_jobs[queue][i].released) active++;
      if (queue_jobs[queue][i].ctx < 0 && next == null) next = queue_jobs[queue][i];
    end
    if (next == null || active >= int'(MAX_JOBS_PER_QUEUE)) return;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_job[ctx] == null) free_ctx.push_back(ctx);
    end
    if (free_ctx.size() == 0) return;
    next.ctx = free_ctx[$urandom_range(free_ctx.size()-1)];
    next.alloc_s = sample;
    ctx_job[next.ctx] = next;
    job_table[next.ctx] = job_entry(next);
  endfunction

  // Answer a pass
  function automatic void answer_pass(int id, bit bad);
    PassRec rec;
    Job job;
    rec = pass_by_id[id];
    pass_by_id.delete(id);
    job = rec.job;
    if ($test$plusargs("ptrace")) begin
      $display("s=%0d done id %0d job %0d key %s bad %0d abort %0d", sample, id, job.idx, rec.key,
               bad, ctx_abort[job.ctx]);
    end
    if (bad && !rec.pass.retry && !halted(job)) begin
      waiting[$sformatf("%0d:%s", job.idx, rec.key)] = rec;
      job.steps[rec.key] = P_WAIT;
      return;
    end
    job.pass_final++;
    job.last_final_s = sample;
    slot_owner[int'(rec.pass.tile)] = "";
    if (bad) begin
      job.steps[rec.key] = P_FAIL;
      if (!halted(job)) begin
        job.errors_expected++;
        job.failed = 1'b1;
        job.halt_s = sample;
      end
      return;
    end
    job.steps[rec.key] = P_GOOD;
    job.steps_good++;

    // Post-processing releases the vector half some time after the super-tile's last tile
    if (rec.pass.last_k && (job.bias_en || job.scale_en)) begin
      string st_key;
      int tiles;
      st_key = $sformatf("%0d:%0d,%0d", job.idx, rec.pass.m0, rec.pass.n0);
      tiles = ceil_div(min_int(SUPER_M, job.m - int'(rec.pass.m0)), ARRAY_ROWS) *
          ceil_div(min_int(SUPER_N, job.n - int'(rec.pass.n0)), ARRAY_COLS);
      st_good[st_key] = st_good.exists(st_key) ? st_good[st_key] + 1 : 1;
      if (st_good[st_key] == tiles) begin
        int half;
        half = int'(rec.pass.vec_half);
        if (vec_release_job[half] != null) fail($sformatf("vector half %0d given twice", half));
        vec_release_job[half] = job;
        vec_release_due[half] = sample + rand_range(1, perf_mode ? 20 : 120);
      end
    end
    if (job.steps_good == job.steps_total && !job.aborted) begin
      job.stored_due = sample + rand_range(1, perf_mode ? 2 : 60);
    end
  endfunction

  // Play abx_ras: abort on errors and at planned points, release when drained
  task automatic drive_aborts();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      Job job;
      job = ctx_job[ctx];
      if (job == null) continue;

      // Start an abort
      if (!ctx_abort[ctx]) begin
        bit start;
        start = 1'b0;
        if (err_abort_due[ctx] >= 0 && err_abort_due[ctx] <= sample) start = 1'b1;
        if (job.abort_plan >= 0 && job.taken && sample >= job.take_s + job.abort_plan &&
            job.stored_s < 0) begin
          start = 1'b1;
        end
        if (job.abort_plan >= 0 && !job.taken && job.ctx >= 0 &&
            sample >= job.alloc_s + job.abort_plan) begin
          start = 1'b1;
        end
        if (start) begin
          ctx_abort[ctx] = 1'b1;
          abort_since[ctx] = sample;
          err_abort_due[ctx] = -1;
          abort_job(job);

          // Let a read of the job that was on its way show just after the abort
          foreach (ar_events[i]) begin
            if (ld_by_tag[ar_events[i].tag] == job && chance(50)) begin
              ar_events[i].due = sample + 1;
              break;
            end
          end
        end
      end else if (release_due[ctx] >= 0 && release_due[ctx] <= sample) begin
        // Release an aborted context
        ctx_abort[ctx] = 1'b0;
        release_job(job);
      end else if (release_due[ctx] < 0 && ctx_idle[ctx] && job.ld_present == job.ld_done &&
                   job.pass_present == job.pass_final && !(ld_valid && ld.ctx == ctx) &&
                   !(pass_valid && pass.ctx == ctx)) begin
        release_due[ctx] = sample + rand_range(1, 4);
      end else if (sample - abort_since[ctx] > ABORT_LIMIT) begin
        fail($sformatf("context %0d never went idle after its abort", ctx));
        abort_since[ctx] = sample;
      end

      // Release a stored job
      if (!ctx_abort[ctx] && job.stored_s >= 0 && release_due[ctx] >= 0 &&
          release_due[ctx] <= sample && !job.released) begin
        if (!ctx_idle[ctx]) fail($sformatf("context %0d not idle at release after store", ctx));
        release_job(job);
      end
    end
  endtask

  function automatic void release_job(Job job);
    job.released = 1'b1;
    job.release_s = sample;
    release_due[job.ctx] = -1;
    ctx_job[job.ctx] = null;
    jobs_finished++;
  endfunction

  // Observe the outputs for the coming clock edge
  task automatic observe();
    bit ld_accept;
    bit pass_accept;

    // Dispatch in round-robin order across queues
    if (disp_take != '0) begin
      int queue;
      Job job;
      queue = -1;
      for (int q = 0; q < NUM_QUEUES; q++) if (disp_take[q]) queue = q;
      if (!$onehot(disp_take)) fail("more than one queue taken");
      if (!disp_valid[queue]) fail("take on a queue with no offer");
      job = ctx_job[disp_ctx[queue]];
      if (job.ordered && !queue_open(job)) fail($sformatf("ordered job %0d taken early", job.idx));
      for (int step = 1; step <= NUM_QUEUES; step++) begin
        int q;
        q = (last_take_queue + step) % NUM_QUEUES;
        if (q == queue) break;
        if (eligible(q)) begin
          fail($sformatf("queue %0d taken ahead of eligible queue %0d", queue, q));
          break;
        end
      end
      last_take_queue = queue;
      job.taken = 1'b1;
      job.take_s = sample;
    end

    // Loads
    if (prev_ld_valid && !prev_ld_accept && (!ld_valid || ld != prev_ld)) begin
      fail("load request changed before it was taken");
    end
    if (ld_valid && !(prev_ld_valid && !prev_ld_accept)) begin
      if ($test$plusargs("trace")) begin
        $display(
            "s=%0d load tag %0d ctx %0d kind %0d addr %h stride %0d bytes %0d rows %0d dst %0d pitch %0d",
            sample, ld.tag, ld.ctx, ld.kind, ld.addr, ld.stride, ld.row_bytes, ld.rows, ld.dst,
            ld.dst_pitch);
      end
      check_load(ld);
    end
    ld_accept = ld_valid && ld_ready;
    if (ld_accept) begin
      int lines;
      int lat;
      int shown;
      lines = int'(ld.rows) * (ceil_div(int'(ld.row_bytes), LB) + 1);
      if (perf_mode) begin
        // Reads go out after those of earlier loads
        shown = (rd_busy_until > sample ? rd_busy_until : sample) + 1;
        rd_busy_until = (rd_busy_until > sample ? rd_busy_until : sample) + lines * 10 / 9;
        lat = rd_busy_until - sample + 250;
      end else begin
        lat = rand_range(ld_lat_min, ld_lat_max);
        shown = sample + rand_range(1, lat);
      end
      ld_events.push_back('{due: sample + lat, tag: int'(ld.tag)});
      ar_events.push_back('{due: shown, tag: int'(ld.tag)});
    end
    prev_ld_valid = ld_valid;
    prev_ld_accept = ld_accept;
    prev_ld = ld;

    // Passes
    if (prev_pass_valid && !prev_pass_accept && (!pass_valid || pass != prev_pass)) begin
      fail("pass changed before it was taken");
    end
    if (pass_valid && !(prev_pass_valid && !prev_pass_accept)) check_pass(pass);
    pass_accept = pass_valid && feed_ready && acc_ready;
    if (perf_mode && feed_ready && !pass_valid && jobs_started() && !all_passes_issued()) begin
      feed_idle_between++;
    end
    if (pass_accept) begin
      int len;
      int lat;
      bit bad;
      len = feed_len(pass.fmt, int'(pass.k_len));
      if (perf_mode) begin
        feed_busy_until = sample + len;
        if (pass_by_id.exists(int'(pass.id))) begin
          pass_by_id[int'(pass.id)].job.feed_cycles += len;
          pass_by_id[int'(pass.id)].job.feed_end_s = sample + len;
        end
        lat = len + 200;
      end else begin
        lat = rand_range(pass_lat_min, pass_lat_max);
      end
      bad = chance(p_bad);
      if (pass_by_id.exists(int'(pass.id))) pass_by_id[int'(pass.id)].accepted = 1'b1;
      pass_events.push_back('{due: sample + lat, id: int'(pass.id), bad: bad});
    end
    prev_pass_valid = pass_valid;
    prev_pass_accept = pass_accept;
    prev_pass = pass;

    // Errors and retries
    if (err_valid) begin
      Job job;
      job = ctx_job[err.ctx];
      errs_total++;
      if (err.code != ST_CHECKSUM) fail($sformatf("error code %0h", err.code));
      if (job == null || job.errors_expected <= job.errors_seen) begin
        fail($sformatf("unexpected checksum error for context %0d", err.ctx));
      end else begin
        job.errors_seen++;
        if (!ctx_abort[err.ctx] && err_abort_due[err.ctx] < 0) begin
          err_abort_due[err.ctx] = sample + rand_range(1, 5);
        end
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_retry[ctx]) begin
        if (ctx_job[ctx] == null) fail($sformatf("retry pulse for free context %0d", ctx));
        else ctx_job[ctx].retry_pulses++;
      end
    end

    check_idle_run();
  endtask

  // Offer state of the round robin
  function automatic bit queue_open(Job job);
    foreach (jobs[i]) begin
      Job other;
      other = jobs[i];
      if (other.queue == job.queue && other != job && other.taken && other.take_s < sample &&
          !(other.stored_s >= 0 && other.stored_s < sample) &&
          !(other.release_s >= 0 && other.release_s < sample)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit eligible(int queue);
    Job job;
    if (!disp_valid[queue]) return 1'b0;
    job = ctx_job[disp_ctx[queue]];
    if (ctx_abort[job.ctx]) return 1'b0;
    return !job.ordered || queue_open(job);
  endfunction

  function automatic bit jobs_started();
    foreach (jobs[i]) if (jobs[i].first_pass_s >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit all_passes_issued();
    foreach (jobs[i]) if (jobs[i].normals < jobs[i].steps_total) return 1'b0;
    return 1'b1;
  endfunction

  // Idle and budget clock against the answers the design has seen
  function automatic void check_idle_run();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      Job job;
      bit held;
      bit pending;
      bit started;
      bit first_now;
      job  = ctx_job[ctx];
      held = job != null && job.taken && !job.released && job.take_s < sample;

      // Idle only when nothing of the job is out
      if (ctx_idle[ctx] && held) begin
        if (job.ld_present != job.ld_done_snap) begin
          fail($sformatf(
               "context %0d idle with %0d loads out", ctx, job.ld_present - job.ld_done_snap));
        end
        if (job.pass_present != job.pass_final_snap) begin
          fail($sformatf(
               "context %0d idle with %0d passes out", ctx, job.pass_present - job.pass_final_snap
               ));
        end
      end
      if (!ctx_idle[ctx] && !held && !(job != null && job.taken && job.take_s == sample)) begin
        fail($sformatf("context %0d busy without a job", ctx));
      end

      // Budget clock, from the first operand read in its own cycle, then registered from the
      // previous cycle
      pending = job != null && job.taken && !(job.stored_s >= 0 && job.stored_s <= sample) &&
          !(job.release_s >= 0 && job.release_s <= sample);
      first_now = pending && job.first_read_s == sample && !ctx_abort[ctx];
      if (!psa_prev[ctx] && !first_now && ctx_run[ctx])
        fail($sformatf("context %0d runs before its first operand read", ctx));
      if (first_now && !ctx_run[ctx]) begin
        fail($sformatf("context %0d does not run in the cycle of its first operand read", ctx));
      end
      if (ctx_run[ctx] && job != null && job.run_start_s < 0) job.run_start_s = sample;
      if (psa_prev[ctx] && busy_prev[ctx] && !ctx_run[ctx]) begin
        fail($sformatf("context %0d paused with work of its own", ctx));
      end
      if (psa_prev[ctx] && !busy_prev[ctx] && !ctx_run[ctx]) begin
        if (!other_prev[ctx]) fail($sformatf("context %0d paused with no other job ahead", ctx));
        pauses_seen++;
        job.pause_cycles++;
      end
      if (ctx_run[ctx] && job != null) job.run_cycles++;

      started = job != null && job.first_read_s >= 0;
      psa_prev[ctx] = pending && started && !ctx_abort[ctx];
      busy_prev[ctx] = job != null && (job.ld_present != job.ld_done_snap || job.pass_present > 0);
      other_prev[ctx] = 1'b0;
      foreach (jobs[i]) begin
        Job other;
        other = jobs[i];
        if (job != null && other != job && other.taken &&
            (other.pass_present != other.pass_final_snap ||
             (other.take_s < job.take_s && !other.aborted && other.normals < other.steps_total) ||
             (other.abort_s >= 0 && other.abort_s >= sample - 20))) begin
          other_prev[ctx] = 1'b1;
        end
      end
    end
  endfunction

  // Final coverage of every job
  function automatic void check_end();
    foreach (jobs[i]) begin
      Job job;
      job = jobs[i];
      if (!job.released) begin
        fail($sformatf(
             "job %0d never finished (taken %0d aborted %0d good %0d/%0d)",
             job.idx,
             job.taken,
             job.aborted,
             job.steps_good,
             job.steps_total
             ));
        continue;
      end
      if (job.retry_pulses != job.retries) begin
        fail($sformatf(
             "job %0d retry pulses %0d for %0d retries", job.idx, job.retry_pulses, job.retries));
      end
      if (job.errors_seen != job.errors_expected) begin
        fail($sformatf(
             "job %0d checksum errors %0d, expected %0d",
             job.idx,
             job.errors_seen,
             job.errors_expected
             ));
      end
      if (job.errors_expected > 0 && job.errors_seen == 0) begin
        fail($sformatf("job %0d second mismatch not reported", job.idx));
      end
      if (job.aborted) continue;
      foreach (job.loads_left[key]) begin
        if (job.loads_left[key] != 0) fail($sformatf("job %0d load %s never issued", job.idx, key));
      end
      if (job.steps_good != job.steps_total) begin
        fail($sformatf("job %0d covered %0d of %0d passes", job.idx, job.steps_good, job.steps_total
             ));
      end
    end
    if (ctx_idle != '1) fail($sformatf("contexts not idle at the end: %b", ctx_idle));
    if (ld_valid || pass_valid) fail("requests still presented at the end");
  endfunction

  // Test setup
  function automatic void configure();
    num_jobs = 16;
    p_ld_ready = 70;
    p_feed_ready = 70;
    p_acc_ready = 80;
    p_bad = 2;
    p_abort = 0;
    p_ordered = 30;
    p_vec = 40;
    ld_lat_min = 1;
    ld_lat_max = 80;
    pass_lat_min = 1;
    pass_lat_max = 60;
    max_m = 3 * SUPER_M + 7;
    max_n = 2 * SUPER_N + 5;
    max_k = 3 * K_STEP + 9;
    perf_mode = 1'b0;
    queue_resets = 1'b0;
    case (test_name)
      "random": begin
      end
      "retry": begin
        p_bad = 20;
        num_jobs = 10;
      end
      "abort": begin
        p_abort = 40;
        queue_resets = 1'b1;
        num_jobs = 20;
      end
      "vector": begin
        p_vec = 100;
        pass_lat_max = 400;
        max_m = 2 * SUPER_M;
        max_k = 4 * K_STEP;
      end
      "ordered": begin
        p_ordered = 100;
        num_jobs = 20;
        max_m = SUPER_M + 3;
        max_n = SUPER_N + 3;
        max_k = K_STEP + 3;
      end
      "stress": begin
        p_ld_ready = 20;
        p_feed_ready = 20;
        p_acc_ready = 30;
        ld_lat_max = 400;
        pass_lat_max = 200;
        p_bad = 5;
        p_abort = 10;
        num_jobs = 10;
      end
      "mx_full": begin
        p_bad = 5;
        p_ordered = 0;
      end
      "perf_gemm", "perf_queue": begin
        perf_mode = 1'b1;
        p_bad = 0;
        p_ordered = 0;
        p_vec = 0;
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $finish;
      end
    endcase
  endfunction

  // Build the job list
  function automatic void make_jobs();
    if (test_name == "perf_gemm") begin
      // 2x2-super-tile jobs with two K steps on one queue: INT8, then INT4 and MXFP4 at
      // one K pair a cycle
      int fmts[3];
      fmts = '{FMT_INT8, FMT_INT4, FP_ENABLE ? FMT_MXFP4 : FMT_INT4};
      foreach (fmts[i]) begin
        Job job;
        job = new();
        job.idx = i;
        job.queue = 0;
        job.fmt = fmts[i];
        job.m = 2 * SUPER_M;
        job.n = 2 * SUPER_N;
        job.k = 2 * K_STEP;
        job.trans_a = i == 2;
        job.lda = job.trans_a ? job.m : job.k;
        job.ldb = job.n;
        job.a_addr = 64'h1000_0000 + i * 64'h100_0000;
        job.b_addr = 64'h2000_0000 + i * 64'h100_0000;
        plan_job(job);
        jobs.push_back(job);
        queue_jobs[0].push_back(job);
      end
      return;
    end
    if (test_name == "mx_full") begin
      // Full super-tile MXFP4 jobs with two K steps in every orientation, padded leading
      // dimensions, so every scale row lands in the scale region at its full size
      for (int i = 0; i < 4; i++) begin
        Job job;
        job = new();
        job.idx = i;
        job.queue = i % NUM_QUEUES;
        job.fmt = FP_ENABLE ? FMT_MXFP4 : FMT_INT4;
        job.m = SUPER_M;
        job.n = SUPER_N;
        job.k = 2 * K_STEP;
        job.trans_a = i[0];
        job.trans_b = i[1];
        job.lda = (job.trans_a ? job.m : job.k) + 2 * (i + 17);
        job.ldb = (job.trans_b ? job.k : job.n) + 2 * (i + 33);
        job.bias_en = i[0];
        job.scale_en = i[1];
        job.a_addr = 64'h1000_0000 + i * 64'h10_0000 + 64'(3 * i);
        job.b_addr = 64'h2000_0000 + i * 64'h10_0000 + 64'(5 * i);
        job.bias_addr = 64'h3000_0000 + i * 64'h1000;
        job.scale_addr = 64'h3100_0000 + i * 64'h1000;
        plan_job(job);
        jobs.push_back(job);
        queue_jobs[job.queue].push_back(job);
      end
      return;
    end
    if (test_name == "perf_queue") begin
      // Queued single super-tile jobs, K half a step, across two queues
      for (int i = 0; i < 6; i++) begin
        Job job;
        job = new();
        job.idx = i;
        job.queue = i % 2;
        job.fmt = FMT_INT8;
        job.m = SUPER_M;
        job.n = SUPER_N;
        job.k = SUPER_M;
        job.trans_a = i[0];
        job.trans_b = i[1];
        job.lda = job.trans_a ? job.m : job.k;
        job.ldb = job.trans_b ? job.k : job.n;
        job.a_addr = 64'h1000_0000 + i * 64'h10_0000;
        job.b_addr = 64'h2000_0000 + i * 64'h10_0000;
        plan_job(job);
        jobs.push_back(job);
        queue_jobs[job.queue].push_back(job);
      end
      return;
    end
    for (int i = 0; i < num_jobs; i++) begin
      Job job;
      job = make_job(i, $urandom_range(NUM_QUEUES - 1));
      if (chance(p_abort)) job.abort_plan = rand_range(0, 3000);
      jobs.push_back(job);
      queue_jobs[job.queue].push_back(job);
    end

    // A queue reset aborts every job of one queue at once
    if (queue_resets) begin
      int queue;
      queue = $urandom_range(NUM_QUEUES - 1);
      foreach (queue_jobs[queue][i]) queue_jobs[queue][i].abort_plan = rand_range(200, 600);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();
    make_jobs();
    $display("tb_seq: build %s test %s seed %0d, %0d jobs", BUILD_NAME, test_name, seed,
             jobs.size());
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_job[ctx] = null;
      abort_since[ctx] = 0;
      err_abort_due[ctx] = -1;
      release_due[ctx] = -1;
      psa_prev[ctx] = 1'b0;
      busy_prev[ctx] = 1'b0;
      other_prev[ctx] = 1'b0;
    end
    for (int tile = 0; tile < TILES; tile++) slot_owner[tile] = "";
    for (int kind = 0; kind < 6; kind++) begin
      for (int half = 0; half < 2; half++) begin
        region_state[kind][half] = 0;
        region_job[kind][half]   = null;
      end
    end
    cur_group = "";
    vec_release_job[0] = null;
    vec_release_job[1] = null;
    vec_release_valid = 1'b0;
    vec_release_half = 1'b0;
    last_take_queue = NUM_QUEUES - 1;
    job_table = '0;
    disp_valid = '0;
    disp_ctx = '0;
    ld_ready = 1'b0;
    ld_done_valid = 1'b0;
    ld_done_tag = '0;
    feed_ready = 1'b0;
    acc_ready = 1'b0;
    pass_done_valid = 1'b0;
    pass_done_id = '0;
    pass_done_bad = 1'b0;
    stored_valid = 1'b0;
    stored_ctx = '0;
    ctx_abort = '0;
    ctx_read_shown = '0;

    // Reset
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Run until every job is returned
    for (sample = 0; sample < MAX_SAMPLES; sample ++) begin
      @(negedge clk);
      drive();
      #1;
      observe();
      if (jobs_finished == jobs.size()) break;
      if (sample % 200000 == 0 && sample > 0) begin
        $display("tb_seq: %0d cycles, %0d of %0d jobs returned", sample, jobs_finished,
                 jobs.size());
      end
    end
    if (sample >= MAX_SAMPLES) fail("time-out");

    // Let the design settle with no traffic
    disp_valid = '0;
    ld_done_valid = 1'b0;
    ctx_read_shown = '0;
    pass_done_valid = 1'b0;
    stored_valid = 1'b0;
    repeat (20) @(negedge clk);
    check_end();
    report();
    $finish;
  end

  // Results and performance figures
  function automatic void report();
    $display(
        "tb_seq: %0d cycles, %0d passes retried, %0d checksum errors, %0d aborts, %0d paused cycles",
        sample, retries_total, errs_total, aborts_total, pauses_seen);
    $display("tb_seq: %0d retries of a tile inside its band, %0d vector halves released",
             mid_band_retries, releases_total);
    begin
      int reading;
      int on_time;
      reading = 0;
      on_time = 0;
      foreach (jobs[i]) begin
        if (jobs[i].first_read_s >= 0) begin
          reading++;
          if (jobs[i].run_start_s == jobs[i].first_read_s) on_time++;
        end
      end
      $display("tb_seq: budget clock started in the cycle of the first operand read for %0d of %0d jobs, %0d reads shown after an abort",
               on_time, reading, reads_after_abort);
    end
    if (test_name == "retry" && mid_band_retries == 0) fail("no retry of a tile inside its band");
    if (test_name == "vector" && releases_total == 0) fail("no vector half released");
    if (test_name == "perf_gemm") begin
      int  busy;
      int  span;
      real util;
      busy = 0;

      // Each job from its first pass to the end of its last, then all from the first load
      foreach (jobs[i]) begin
        Job  job;
        real products;
        int  peak;
        fmt_in_e fmt;
        job  = jobs[i];
        fmt  = fmt_in_e'(job.fmt);
        busy += job.feed_cycles;
        span = job.feed_end_s - job.first_pass_s;
        util = real'(job.feed_cycles) / real'(span);
        products = real'(job.m) * real'(job.n) * real'(job.k);
        peak = job.four() ? 2 * ARRAY_ROWS * ARRAY_COLS : ARRAY_ROWS * ARRAY_COLS;
        $display("tb_seq: job %0d %s array busy %0d of %0d cycles, %0.1f%%, %0.0f products a cycle of %0d",
                 i, fmt.name(), job.feed_cycles, span, 100.0 * util, products / real'(span),
                 peak);
        if (job.feed_cycles != job.steps_total * feed_len(fmt, K_STEP)) begin
          fail($sformatf("job %0d array cycles %0d differ from its passes", i, job.feed_cycles));
        end
        if (util < 0.90) fail($sformatf("job %0d utilization %0.3f below 0.90", i, util));
      end
      span = jobs[jobs.size()-1].feed_end_s - jobs[0].first_req_s;
      util = real'(busy) / real'(span);
      $display("tb_seq: array busy %0d of %0d cycles from the first load, %0.1f%%", busy, span,
               100.0 * util);
      if (util < 0.90) fail($sformatf("utilization %0.3f below 0.90", util));
    end
    if (test_name == "perf_queue") begin
      $display("tb_seq: feeder idle %0d cycles while passes remained", feed_idle_between);
      foreach (jobs[i]) begin
        $display("tb_seq: job %0d passes %0d..%0d, budget clock %0d cycles, paused %0d", i,
                 jobs[i].first_pass_s, jobs[i].last_pass_s, jobs[i].run_cycles,
                 jobs[i].pause_cycles);
      end
      begin
        Job order[$];
        order = jobs;
        order.sort() with (item.first_pass_s);
        for (int i = 1; i < order.size(); i++) begin
          if (order[i].first_pass_s > order[i-1].last_pass_s + SUPER_M + 4) begin
            fail($sformatf(
                 "gap of %0d cycles between job %0d and job %0d",
                 order[i].first_pass_s - order[i-1].last_pass_s,
                 order[i-1].idx,
                 order[i].idx
                 ));
          end
          if (order[i].pause_cycles == 0) begin
            fail($sformatf(
                 "job %0d budget clock never paused behind job %0d", order[i].idx, order[i-1].idx));
          end
        end
      end
      if (feed_idle_between > 4) fail("feeder idle between queued jobs");
    end
    if (errors == 0) $display("PASS tb_seq %s %s seed %0d", BUILD_NAME, test_name, seed);
    else $display("FAIL tb_seq %s %s seed %0d: %0d errors", BUILD_NAME, test_name, seed, errors);
  endfunction

endmodule
