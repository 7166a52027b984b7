// Accumulator unit testbench

module tb_acc;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  import "DPI-C" function int unsigned abx_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned abx_fp32_from_fixed(
    input longint value,
    input int exponent
  );

  localparam int unsigned LINE_VALS = LINE_BYTES / 4;
  localparam int unsigned ROW_LINES = ARRAY_COLS / LINE_VALS;
  localparam int unsigned DRAIN_DELAY = 4;
  localparam int unsigned TIMEOUT = 400_000;
  localparam logic [31:0] FP32_NAN = 32'h7fc0_0000;
  localparam int unsigned STASH_COUNT_W = $clog2(abx_acc_pkg::HALF_STASH_DEPTH + 1);
  localparam int unsigned STASH_PTR_W = $clog2(abx_acc_pkg::HALF_STASH_DEPTH);
  localparam int unsigned HALF_IDX_W = (HALF_COLS > 1) ? $clog2(HALF_COLS) : 1;
  localparam int unsigned FOLD_STAGES = FP_ENABLE ? abx_acc_fp_pkg::FP_ADD_LAT : 1;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 i_clk = !i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic void report(string name, int bad);
    if (bad == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d errors)", name, bad);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block sum conversion against the reference model
  // ---------------------------------------------------------------------------
  logic                         cvt_valid;
  logic        [CELL_ACC_W-1:0] cvt_value;
  logic signed [          11:0] cvt_exponent;
  logic                         cvt_out_valid;
  logic        [          31:0] cvt_out;
  logic        [          31:0] cvt_expect    [$];
  int                           cvt_bad = 0;
  int                           cvt_seen = 0;

  if (FP_ENABLE) begin : g_cvt
    abx_acc_cvt #(
        .IN_W (CELL_ACC_W),
        .TAG_W(1)
    ) u_cvt (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (cvt_valid),
        .i_value   (cvt_value),
        .i_exponent(cvt_exponent),
        .i_nan     (1'b0),
        .i_tag     (1'b0),
        .i_ctl     (1'b0),
        .o_valid   (cvt_out_valid),
        .o_value   (cvt_out),
        .o_tag     (),
        .o_ctl     ()
    );
  end else begin : g_no_cvt
    assign cvt_out_valid = 1'b0;
    assign cvt_out = '0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && cvt_out_valid) begin
      logic [31:0] want;
      want = cvt_expect.pop_front();
      cvt_seen++;
      if (cvt_out !== want) begin
        cvt_bad++;
        if (cvt_bad <= 10) begin
          $display("ERROR convert: got %08h want %08h", cvt_out, want);
        end
      end
    end
  end

  task automatic run_cvt(int count);
    for (int i = 0; i < count; i++) begin
      longint value;
      int exponent;
      int bits;
      bits  = $urandom_range(1, CELL_ACC_W - 1);
      value = longint'({$urandom, $urandom}) >>> (64 - bits);
      if ($urandom_range(0, 9) == 0) begin
        value = 0;
      end
      exponent = $urandom_range(0, 508) - 274;
      cvt_valid <= 1'b1;
      cvt_value <= CELL_ACC_W'(value);
      cvt_exponent <= 12'(exponent);
      cvt_expect.push_back(abx_fp32_from_fixed(value, exponent));
      @(posedge i_clk);
    end
    cvt_valid <= 1'b0;
    repeat (8) @(posedge i_clk);
    report("block sum to FP32 conversion", cvt_bad + ((cvt_seen == count) ? 0 : 1));
  endtask

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  logic                                        i_pass_valid;
  logic                                        o_pass_ready;
  pass_t                                       i_pass;
  logic                                        i_feed_ready;
  logic                                        i_skip_valid;
  logic     [PASS_SEQ_W-1:0]                   i_skip_seq;
  drain_t   [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0] i_drain;
  chk_t     [ARRAY_ROWS-1:0]                   i_chk;
  arr_err_t                                    i_arr_err;
  logic                                        i_mx_valid;
  mx_blk_t                                     i_mx;
  logic                                        o_sp_valid;
  logic                                        i_sp_ready;
  sp_req_t                                     o_sp_req;
  logic                                        i_sp_rsp_valid;
  sp_rsp_t                                     i_sp_rsp;
  logic                                        o_pre_valid;
  logic                                        i_pre_ready;
  sp_req_t                                     o_pre_req;
  logic                                        i_pre_rsp_valid;
  sp_rsp_t                                     i_pre_rsp;
  logic                                        o_pass_done_valid;
  logic     [ PASS_ID_W-1:0]                   o_pass_done_id;
  logic                                        o_pass_done_bad;
  logic                                        o_out_valid;
  logic                                        i_out_ready;
  acc_out_t                                    o_out;
  logic     [   NUM_CTX-1:0]                   i_ctx_abort;
  logic     [   NUM_CTX-1:0]                   o_ctx_idle;
  logic                                        o_err_valid;
  job_err_t                                    o_err;
  logic                                        o_cnt_cksum;

  abx_acc u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pass_valid     (i_pass_valid),
      .o_pass_ready     (o_pass_ready),
      .i_pass           (i_pass),
      .i_feed_ready     (i_feed_ready),
      .i_skip_valid     (i_skip_valid),
      .i_skip_seq       (i_skip_seq),
      .i_drain          (i_drain),
      .i_chk            (i_chk),
      .i_arr_err        (i_arr_err),
      .i_mx_valid       (i_mx_valid),
      .i_mx             (i_mx),
      .o_sp_valid       (o_sp_valid),
      .i_sp_ready       (i_sp_ready),
      .o_sp_req         (o_sp_req),
      .i_sp_rsp_valid   (i_sp_rsp_valid),
      .i_sp_rsp         (i_sp_rsp),
      .o_pre_valid      (o_pre_valid),
      .i_pre_ready      (i_pre_ready),
      .o_pre_req        (o_pre_req),
      .i_pre_rsp_valid  (i_pre_rsp_valid),
      .i_pre_rsp        (i_pre_rsp),
      .o_pass_done_valid(o_pass_done_valid),
      .o_pass_done_id   (o_pass_done_id),
      .o_pass_done_bad  (o_pass_done_bad),
      .o_out_valid      (o_out_valid),
      .i_out_ready      (i_out_ready),
      .o_out            (o_out),
      .i_ctx_abort      (i_ctx_abort),
      .o_ctx_idle       (o_ctx_idle),
      .o_err_valid      (o_err_valid),
      .o_err            (o_err),
      .o_cnt_cksum      (o_cnt_cksum)
  );

  // Faults a pass can carry
  typedef enum int {
    FAULT_NONE,
    FAULT_DRAIN,
    FAULT_CHECK,
    FAULT_ARRAY,
    FAULT_TILE_PARITY,
    FAULT_FOLD,
    FAULT_POISON,
    FAULT_WRITEBACK,
    FAULT_GAP,
    FAULT_NO_CHECK,
    FAULT_TAG,
    FAULT_STASH_COL,
    FAULT_STASH_VALUE,
    FAULT_PRE_ROW,
    FAULT_PRE_ROW_HELD,
    FAULT_PRE_SHADOW,
    FAULT_PRE_OUT,
    FAULT_TAG_QUEUED
  } fault_e;

  // One pass as the testbench's sequencer and array see it
  class pass_rec;
    pass_t         pass;
    int            blocks;
    int            length;
    bit            is_fp;
    bit            mxfp4;
    fault_e        fault;
    int            fault_row;
    int            fault_col;
    int            tag_ahead;
    int unsigned   tag_cycle;
    bit            expect_bad;
    bit            aborted;
    bit            dropped;
    bit            accepted;
    int            slot;
    bit            done;
    bit            answer_bad;
    // Drained values per block, row and column, and the MX records
    longint        value      [][] [];
    logic   [ 7:0] scale_a    [][];
    logic   [ 7:0] scale_b    [][];
    bit            nan_a      [][];
    bit            nan_b      [][];
    // Partial sums before and after the pass
    logic   [31:0] old_sum    [][];
    logic   [31:0] new_sum    [][];
  endclass

  // ---------------------------------------------------------------------------
  // Scratchpad with fixed read latency, random acceptance and poison
  // ---------------------------------------------------------------------------
  line_t   mem               [int];
  bit      poison_line       [int];
  int      sp_ready_pct = 80;
  logic    rsp_valid_q       [SPAD_RD_LAT];
  sp_rsp_t rsp_q             [SPAD_RD_LAT];
  int      psum_writes = 0;
  int      stray_sp = 0;
  int      both_ports = 0;

  function automatic line_t read_line(int addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  function automatic int psum_addr(int tile, int row, int line);
    return PSUM_BASE + tile * PSUM_TILE_LINES + row * PSUM_ROW_LINES + line;
  endfunction

  function automatic logic [31:0] psum_value(int tile, int row, int col);
    return read_line(psum_addr(tile, row, col / LINE_VALS)) [32*(col%LINE_VALS)+:32];
  endfunction

  always @(posedge i_clk) begin
    i_sp_ready  <= ($urandom_range(0, 99) < sp_ready_pct);
    i_pre_ready <= ($urandom_range(0, 99) < sp_ready_pct);
  end

  function automatic void check_addr(int addr);
    if (addr < PSUM_BASE || addr >= PSUM_BASE + TILES * PSUM_TILE_LINES) begin
      stray_sp++;
      $display("ERROR access to line %0d outside the partial-sum region", addr);
    end
  endfunction

  always @(posedge i_clk) begin
    sp_rsp_t rsp;
    for (int i = SPAD_RD_LAT - 1; i > 0; i--) begin
      rsp_valid_q[i] <= rsp_valid_q[i-1];
      rsp_q[i] <= rsp_q[i-1];
    end
    rsp_valid_q[0] <= 1'b0;
    if (i_rst_n && o_sp_valid && i_sp_ready && o_pre_valid && i_pre_ready) begin
      both_ports++;
    end
    // Writebacks on one port, preload reads on the other
    if (i_rst_n && o_sp_valid && i_sp_ready) begin
      int addr;
      addr = int'(o_sp_req.addr);
      check_addr(addr);
      if (!o_sp_req.we || o_sp_req.cw_en != '1) begin
        stray_sp++;
        $display("ERROR writeback port request that is not a write of every codeword");
      end else begin
        mem[addr] = o_sp_req.wdata;
        psum_writes++;
      end
    end
    if (i_rst_n && o_pre_valid && i_pre_ready) begin
      int addr;
      addr = int'(o_pre_req.addr);
      check_addr(addr);
      if (o_pre_req.we) begin
        stray_sp++;
        $display("ERROR write on the preload port");
      end
      rsp.poison = poison_line.exists(addr);
      rsp.corrected = 1'b0;
      rsp.rdata = read_line(addr);
      rsp_valid_q[0] <= 1'b1;
      rsp_q[0] <= rsp;
    end
  end

  assign i_sp_rsp_valid = 1'b0;
  assign i_sp_rsp = '0;
  assign i_pre_rsp_valid = rsp_valid_q[SPAD_RD_LAT-1] && i_rst_n;
  assign i_pre_rsp = rsp_q[SPAD_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Behavioural array: skewed drains, check values and MX records by cycle
  // ---------------------------------------------------------------------------
  drain_t      drain_at            [int] [int];
  chk_t        chk_at              [int] [int];
  mx_blk_t     mx_at               [int];
  arr_err_t    err_at              [int];
  int          feed_ready_pct = 80;
  int          chk_delay = 2;
  int          gap_max = 3;
  int unsigned array_free = 0;
  int unsigned array_busy = 0;
  int unsigned array_idle = 0;

  always @(posedge i_clk) begin
    int t;
    t = cycle + 1;
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      for (int h = 0; h < DRAIN_HALVES; h++) begin
        int key;
        key = r * DRAIN_HALVES + h;
        i_drain[r][h] <= (drain_at.exists(t) && drain_at[t].exists(key)) ? drain_at[t][key] : '0;
      end
      i_chk[r] <= (chk_at.exists(t) && chk_at[t].exists(r)) ? chk_at[t][r] : '0;
    end
    i_mx_valid <= mx_at.exists(t);
    i_mx <= mx_at.exists(t) ? mx_at[t] : '0;
    i_arr_err <= err_at.exists(t) ? err_at[t] : '0;
    drain_at.delete(cycle - 2);
    chk_at.delete(cycle - 2);
    mx_at.delete(cycle - 2);
    err_at.delete(cycle - 2);
    i_feed_ready <= ($urandom_range(0, 99) < feed_ready_pct);
  end

  // Exact FP block folding, the order the specification fixes
  function automatic logic [31:0] fold_fp(logic [31:0] start, pass_rec p, int r, int c);
    logic [31:0] sum;
    sum = start;
    for (int b = 0; b < p.blocks; b++) begin
      logic [31:0] v;
      int exponent;
      exponent = p.mxfp4 ? int'(p.scale_a[b][r]) + int'(p.scale_b[b][c]) - 254 - 2 : -18;
      if (p.nan_a[b][r] || p.nan_b[b][c] || p.scale_a[b][r] == 8'hff || p.scale_b[b][c] == 8'hff) begin
        v = FP32_NAN;
      end else begin
        v = abx_fp32_from_fixed(p.value[b][r][c], exponent);
      end
      sum = abx_fp32_add(sum, v);
    end
    return sum;
  endfunction

  // Cycles of one FP block: 32 elements, one K pair a cycle in MXFP4
  function automatic int block_cycles(pass_rec p);
    return p.mxfp4 ? 16 : 32;
  endfunction

  // Schedule a pass the moment the array takes it. Half h of a row drains columns
  // h * HALF_COLS to (h + 1) * HALF_COLS - 1, column c c cycles after column 0.
  task automatic schedule(pass_rec p);
    int unsigned start;
    int          seq;
    int          span;
    seq   = int'(p.pass.id[PASS_SEQ_W-1:0]);
    span  = block_cycles(p);
    start = cycle + $urandom_range(8, 16);
    if (start < array_free) begin
      start = array_free;
    end
    if (array_free != 0) begin
      array_idle += start - array_free;
    end
    array_busy += p.is_fp ? span * p.blocks : p.length;
    for (int b = 0; b < p.blocks; b++) begin
      int unsigned block_end;
      mx_blk_t mx;
      block_end = start + (p.is_fp ? span * (b + 1) : p.length) - 1;
      mx = '0;
      for (int r = 0; r < ARRAY_ROWS; r++) begin
        mx.scale_a[r] = p.scale_a[b][r];
        mx.nan_a[r]   = p.nan_a[b][r];
      end
      for (int c = 0; c < ARRAY_COLS; c++) begin
        mx.scale_b[c] = p.scale_b[b][c];
        mx.nan_b[c]   = p.nan_b[b][c];
      end
      mx.pass_seq  = PASS_SEQ_W'(seq);
      mx.pass_last = b == p.blocks - 1;
      if (p.is_fp) begin
        mx_at[start+span*b] = mx;
      end
      for (int r = 0; r < ARRAY_ROWS; r++) begin
        longint row_sum;
        chk_t   chk;
        row_sum = 0;
        for (int c = 0; c < ARRAY_COLS; c++) begin
          drain_t d;
          longint v;
          v = p.value[b][r][c];
          row_sum += v;
          if (p.fault == FAULT_DRAIN && r == p.fault_row && c == p.fault_col && b == p.blocks - 1) begin
            v = v + 1;
          end
          d.valid = 1'b1;
          d.pass_last = b == p.blocks - 1;
          d.pass_seq = PASS_SEQ_W'(seq);
          d.data = CELL_ACC_W'(v);
          // An upset pass number on the drain that opens a row's block
          if (p.fault == FAULT_TAG && r == p.fault_row && c == 0 && b == p.blocks - 1) begin
            d.pass_seq = d.pass_seq ^ PASS_SEQ_W'(1 << (p.fault_col % PASS_SEQ_W));
          end
          // An upset that turns it into the number of a pass queued behind this one
          if (p.fault == FAULT_TAG_QUEUED && r == p.fault_row && c == 0 && b == p.blocks - 1) begin
            d.pass_seq = PASS_SEQ_W'(seq + p.tag_ahead);
            p.tag_cycle = block_end + DRAIN_DELAY + r;
          end
          // A cell with broken tags leaves its drain out
          if (!(p.fault == FAULT_GAP && r == p.fault_row && c == p.fault_col && b == p.blocks - 1)) begin
            drain_at[block_end+DRAIN_DELAY+r+c][r*DRAIN_HALVES+c/HALF_COLS] = d;
          end
        end
        chk.valid = 1'b1;
        chk.pass_last = b == p.blocks - 1;
        chk.pass_seq = PASS_SEQ_W'(seq);
        chk.data = CHK_W'(row_sum);
        if (p.fault == FAULT_CHECK && r == p.fault_row && b == 0) begin
          chk.data = chk.data ^ CHK_W'(1 << p.fault_col);
        end
        if (!(p.fault == FAULT_NO_CHECK && r == p.fault_row && b == p.blocks - 1)) begin
          chk_at[block_end+DRAIN_DELAY+r+ARRAY_COLS-1+chk_delay][r] = chk;
        end
      end
      if (p.fault == FAULT_ARRAY && b == p.blocks - 1) begin
        arr_err_t e;
        e.valid = 1'b1;
        e.pass_seq = PASS_SEQ_W'(seq);
        err_at[block_end+DRAIN_DELAY+ARRAY_ROWS+ARRAY_COLS+2] = e;
      end
    end
    array_free = start + (p.is_fp ? span * p.blocks : p.length) + $urandom_range(0, gap_max);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer model: passes of a job's K steps, retries and aborts
  // ---------------------------------------------------------------------------
  pass_rec                  inflight            [int];
  pass_rec                  issue_q             [      $];
  pass_rec                  stream_q            [      $];
  logic     [PASS_ID_W-1:0] next_id = '0;
  int                       done_bad = 0;
  int                       outcome_bad = 0;
  int                       data_bad = 0;
  int                       beat_bad = 0;
  int                       passes_done = 0;
  int                       cksum_pulses = 0;
  int                       bad_passes = 0;
  job_err_t                 err_log             [      $];
  bit                       tile_busy           [  TILES];
  bit                       presented = 1'b0;
  bit                       job_stop            [NUM_CTX];
  int                       out_ready_pct = 80;
  int                       fault_col_pick = -1;

  // Fill a pass with values for its format and shape
  function automatic pass_rec make_pass(ctx_t ctx, fmt_in_e fmt, int tile, int rows, int cols,
                                        int k_len, bit first_k, bit last_k, int m0, int n0,
                                        bit rb_last, bit job_last);
    pass_rec p;
    p = new();
    p.pass = '0;
    p.pass.ctx = ctx;
    p.pass.fmt = fmt;
    p.pass.tile = TILE_W'(tile);
    p.pass.tile_m = SUPER_M_W'((tile / TILES_N) * ARRAY_ROWS);
    p.pass.tile_n = SUPER_N_W'((tile % TILES_N) * ARRAY_COLS);
    p.pass.rows = (ROW_W + 1)'(rows);
    p.pass.cols = (COL_W + 1)'(cols);
    p.pass.k_len = KSTEP_W'(k_len);
    p.pass.first_k = first_k;
    p.pass.last_k = last_k;
    p.pass.m0 = 16'(m0);
    p.pass.n0 = 16'(n0);
    p.pass.vec_half = 1'($urandom_range(0, 1));
    p.pass.rb_last = rb_last;
    p.pass.job_last = job_last;
    p.is_fp = fmt == FMT_E4M3 || fmt == FMT_MXFP4;
    p.mxfp4 = fmt == FMT_MXFP4;
    p.blocks = p.is_fp ? (k_len + 31) / 32 : 1;
    p.length = (fmt == FMT_INT4) ? (k_len + 1) / 2 : k_len;
    if (p.length < 32) begin
      p.length = 32;
    end
    p.fault   = FAULT_NONE;
    p.value   = new[p.blocks];
    p.scale_a = new[p.blocks];
    p.scale_b = new[p.blocks];
    p.nan_a   = new[p.blocks];
    p.nan_b   = new[p.blocks];
    for (int b = 0; b < p.blocks; b++) begin
      p.value[b]   = new[ARRAY_ROWS];
      p.scale_a[b] = new[ARRAY_ROWS];
      p.scale_b[b] = new[ARRAY_COLS];
      p.nan_a[b]   = new[ARRAY_ROWS];
      p.nan_b[b]   = new[ARRAY_COLS];
      for (int r = 0; r < ARRAY_ROWS; r++) begin
        p.value[b][r]   = new[ARRAY_COLS];
        p.scale_a[b][r] = p.mxfp4 ? 8'(random_scale()) : 8'd127;
        p.nan_a[b][r]   = (fmt == FMT_E4M3) && r < rows && $urandom_range(0, 199) == 0;
        for (int c = 0; c < ARRAY_COLS; c++) begin
          p.value[b][r][c] = (r < rows && c < cols) ? random_sum(fmt) : 0;
        end
      end
      for (int c = 0; c < ARRAY_COLS; c++) begin
        p.scale_b[b][c] = p.mxfp4 ? 8'(random_scale()) : 8'd127;
        p.nan_b[b][c]   = (fmt == FMT_E4M3) && c < cols && $urandom_range(0, 199) == 0;
      end
    end
    return p;
  endfunction

  function automatic int random_scale();
    case ($urandom_range(
        0, 29
    ))
      0: return 255;
      1: return 0;
      2: return 254;
      3: return $urandom_range(0, 40);
      4: return $urandom_range(215, 254);
      default: return $urandom_range(110, 144);
    endcase
  endfunction

  // An exact pass or block sum for a format
  function automatic longint random_sum(fmt_in_e fmt);
    longint v;
    int bits;
    case (fmt)
      FMT_E4M3:  bits = $urandom_range(1, 41);
      FMT_MXFP4: bits = $urandom_range(1, 13);
      default:   bits = $urandom_range(1, 23);
    endcase
    v = longint'({$urandom, $urandom}) >>> (64 - bits);
    if ($urandom_range(0, 15) == 0) begin
      v = 0;
    end
    return v;
  endfunction

  // Work out the partial sums the pass must leave
  function automatic void expect_after(pass_rec p);
    int tile;
    tile = int'(p.pass.tile);
    p.old_sum = new[ARRAY_ROWS];
    p.new_sum = new[ARRAY_ROWS];
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      p.old_sum[r] = new[ARRAY_COLS];
      p.new_sum[r] = new[ARRAY_COLS];
      for (int c = 0; c < ARRAY_COLS; c++) begin
        logic [31:0] old;
        p.old_sum[r][c] = psum_value(tile, r, c);
        old = p.pass.first_k ? 32'd0 : p.old_sum[r][c];
        if (p.is_fp) begin
          p.new_sum[r][c] = fold_fp(old, p, r, c);
        end else begin
          p.new_sum[r][c] = old + 32'(p.value[0][r][c]);
        end
      end
    end
  endfunction

  // Present passes in order, holding each until the accumulator and feeder take it
  initial begin
    i_pass_valid = 1'b0;
    i_pass = '0;
    wait (i_rst_n);
    forever begin
      @(posedge i_clk);
      if (i_pass_valid && o_pass_ready && i_feed_ready) begin
        pass_rec p;
        p = issue_q.pop_front();
        p.accepted = 1'b1;
        p.slot = int'(u_dut.u_slots.ctl.next);
        // The feeder sends nothing of a pass it drops
        if (!p.dropped) begin
          schedule(p);
        end
        // A bad first pass of the last K step sends one empty beat that opens its row block
        if (p.pass.last_k && (!p.expect_bad || !p.pass.retry) && p.fault != FAULT_POISON &&
            !p.aborted && !p.dropped) begin
          stream_q.push_back(p);
        end
        i_pass_valid <= 1'b0;
        presented = 1'b0;
      end
      // Drop aborted passes that were never presented
      while (!presented && issue_q.size() > 0 && issue_q[0].aborted) begin
        pass_rec p;
        p = issue_q.pop_front();
        inflight.delete(int'(p.pass.id));
        tile_busy[int'(p.pass.tile)] = 1'b0;
      end
      if (!presented && issue_q.size() > 0 && $urandom_range(0, 3) != 0) begin
        i_pass_valid <= 1'b1;
        i_pass <= issue_q[0].pass;
        presented = 1'b1;
      end
    end
  end

  // Give a pass its id and queue it; a retry keeps its tile
  task automatic issue(pass_rec p, bit is_retry);
    while (!is_retry && tile_busy[int'(p.pass.tile)]) @(posedge i_clk);
    while (inflight.exists(int'(next_id))) @(posedge i_clk);
    if (job_stop[p.pass.ctx]) begin
      p.aborted = 1'b1;
      if (is_retry) begin
        tile_busy[int'(p.pass.tile)] = 1'b0;
      end
      return;
    end
    p.pass.id = next_id;
    next_id = next_id + 1'b1;
    tile_busy[int'(p.pass.tile)] = 1'b1;
    expect_after(p);
    p.expect_bad = p.fault inside {FAULT_DRAIN, FAULT_CHECK, FAULT_ARRAY, FAULT_TILE_PARITY,
                                   FAULT_FOLD, FAULT_GAP, FAULT_NO_CHECK, FAULT_TAG,
                                   FAULT_TAG_QUEUED,
                                   FAULT_STASH_COL, FAULT_STASH_VALUE, FAULT_PRE_ROW,
                                   FAULT_PRE_ROW_HELD, FAULT_PRE_SHADOW, FAULT_PRE_OUT};
    inflight[int'(p.pass.id)] = p;
    issue_q.push_back(p);
    if (p.fault inside {FAULT_TILE_PARITY, FAULT_FOLD, FAULT_WRITEBACK, FAULT_STASH_COL,
                        FAULT_STASH_VALUE, FAULT_PRE_ROW, FAULT_PRE_ROW_HELD, FAULT_PRE_SHADOW,
                        FAULT_PRE_OUT}) begin
      fork
        inject_later(p);
      join_none
    end
  endtask

  // Check the answer to each pass
  always @(posedge i_clk) begin
    if (i_rst_n && o_pass_done_valid) begin
      pass_rec p;
      int id;
      id = int'(o_pass_done_id);
      if (!inflight.exists(id) || !inflight[id].accepted) begin
        done_bad++;
        $display("ERROR pass done for unknown id %0d", id);
      end else begin
        p = inflight[id];
        inflight.delete(id);
        passes_done++;
        p.done = 1'b1;
        p.answer_bad = o_pass_done_bad;
        if (!p.aborted) begin
          if (o_pass_done_bad != p.expect_bad) begin
            outcome_bad++;
            $display("ERROR pass %0d tile %0d fault %s: bad %0b, expected %0b", id, p.pass.tile,
                     p.fault.name(), o_pass_done_bad, p.expect_bad);
          end
          if (!p.pass.last_k && p.fault != FAULT_WRITEBACK) begin
            check_psum(p, !o_pass_done_bad && p.fault == FAULT_NONE);
          end
          if (o_pass_done_bad) begin
            bad_passes++;
          end
        end
        // A first bad pass keeps its tile for the retry
        if (!(o_pass_done_bad && !p.pass.retry && !p.aborted)) begin
          tile_busy[int'(p.pass.tile)] = 1'b0;
        end
      end
    end
    if (i_rst_n && o_cnt_cksum) begin
      cksum_pulses++;
    end
    if (i_rst_n && o_err_valid) begin
      err_log.push_back(o_err);
    end
  end

  // After a writeback the tile holds the new sums; after a bad pass it is untouched
  function automatic void check_psum(pass_rec p, bit written);
    int mismatches;
    mismatches = 0;
    for (int r = 0; r < int'(p.pass.rows); r++) begin
      for (int c = 0; c < ARRAY_COLS; c++) begin
        logic [31:0] want;
        logic [31:0] got;
        want = written ? p.new_sum[r][c] : p.old_sum[r][c];
        got  = psum_value(int'(p.pass.tile), r, c);
        if (got !== want) begin
          mismatches++;
          if (data_bad + mismatches <= 10) begin
            $display("ERROR tile %0d row %0d col %0d (%s, first_k %0b): got %08h want %08h",
                     p.pass.tile, r, c, p.is_fp ? "fp" : "int", p.pass.first_k, got, want);
          end
        end
      end
    end
    data_bad += mismatches;
  endfunction

  // Streamed tiles in pass order, one row's POST_LANES values a beat
  int stream_row = 0;
  int stream_beat = 0;

  always @(posedge i_clk) begin
    i_out_ready <= ($urandom_range(0, 99) < out_ready_pct);
  end

  function automatic acc_out_t expect_beat(pass_rec p, int row, int beat);
    acc_out_t want;
    int first;
    int count;
    int cols;
    bit last;
    cols = int'(p.pass.cols);
    first = beat * POST_LANES;
    count = (cols - first < POST_LANES) ? cols - first : POST_LANES;
    want = '0;
    want.ctx = p.pass.ctx;
    want.is_fp = p.is_fp;
    want.m = p.pass.m0 + 16'(p.pass.tile_m) + 16'(row);
    want.n0 = p.pass.n0 + 16'(p.pass.tile_n) + 16'(first);
    want.count = (POST_W + 1)'(count);
    want.vec_half = p.pass.vec_half;
    want.row_last = first + count >= cols;
    last = want.row_last && row == int'(p.pass.rows) - 1;
    want.tile_last = last;
    want.job_last = last && p.pass.job_last;
    if (p.expect_bad) begin
      want.count = '0;
      want.row_last = 1'b0;
      want.tile_last = 1'b0;
      want.job_last = 1'b0;
      return want;
    end
    for (int v = 0; v < count; v++) begin
      want.data[v] = p.new_sum[row][first+v];
    end
    return want;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && o_out_valid && i_out_ready) begin
      acc_out_t want;
      // An aborted pass may stop in the middle of its tile
      while (stream_q.size() > 0 && stream_q[0].aborted &&
             (o_out.ctx != stream_q[0].pass.ctx ||
              o_out.m != expect_beat(
          stream_q[0], stream_row, stream_beat
      ).m || o_out.n0 != expect_beat(
          stream_q[0], stream_row, stream_beat
      ).n0)) begin
        void'(stream_q.pop_front());
        stream_row  = 0;
        stream_beat = 0;
      end
      if (stream_q.size() == 0) begin
        beat_bad++;
        $display("ERROR unexpected beat for context %0d row %0d", o_out.ctx, o_out.m);
      end else begin
        pass_rec p;
        p = stream_q[0];
        want = expect_beat(p, stream_row, stream_beat);
        for (int v = int'(want.count); v < POST_LANES; v++) begin
          want.data[v] = o_out.data[v];
        end
        if (o_out !== want && !p.aborted && p.fault != FAULT_WRITEBACK) begin
          beat_bad++;
          if (beat_bad <= 10) begin
            $display(
                "ERROR beat tile %0d row %0d beat %0d: got m %0d n0 %0d count %0d flags %b%b%b",
                p.pass.tile, stream_row, stream_beat, o_out.m, o_out.n0, o_out.count,
                o_out.row_last, o_out.tile_last, o_out.job_last);
            for (int v = 0; v < int'(want.count); v++) begin
              if (o_out.data[v] !== want.data[v]) begin
                $display("ERROR   lane %0d: got %08h want %08h", v, o_out.data[v], want.data[v]);
              end
            end
          end
        end
        if (p.expect_bad) begin
          void'(stream_q.pop_front());
          stream_row  = 0;
          stream_beat = 0;
        end else if (want.row_last) begin
          stream_beat = 0;
          stream_row++;
        end else begin
          stream_beat++;
        end
        if (!p.expect_bad && want.row_last && stream_row == int'(p.pass.rows)) begin
          void'(stream_q.pop_front());
          stream_row  = 0;
          stream_beat = 0;
        end
      end
    end
  end

  // Flip a bit of a tile-buffer entry of lane 0 or of the last lane, by column
  task automatic flip_entry(bit last_lane, abx_acc_pkg::slot_idx_t slot, int col, int bit_index);
    int local_col;
    local_col = col % HALF_COLS;
    if (!last_lane && col < HALF_COLS) begin
      u_dut.g_lane[0].u_lane.g_half[0].u_half.buf_r[slot][local_col][bit_index] ^= 1'b1;
    end else if (!last_lane) begin
      u_dut.g_lane[0].u_lane.g_half[1].u_half.buf_r[slot][local_col][bit_index] ^= 1'b1;
    end else if (col < HALF_COLS) begin
      u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[0].u_half.buf_r[slot][local_col][bit_index] ^= 1'b1;
    end else begin
      u_dut.g_lane[ARRAY_ROWS-1].u_lane.g_half[1].u_half.buf_r[slot][local_col][bit_index] ^= 1'b1;
    end
  endtask

  // Lane 0's fold in one half
  function automatic bit lane0_folds(int half, abx_acc_pkg::slot_idx_t slot);
    if (half == 0) begin
      return u_dut.g_lane[0].u_lane.g_half[0].u_half.fold.valid &&
          u_dut.g_lane[0].u_lane.g_half[0].u_half.fold.slot == slot;
    end
    return u_dut.g_lane[0].u_lane.g_half[1].u_half.fold.valid &&
        u_dut.g_lane[0].u_lane.g_half[1].u_half.fold.slot == slot;
  endfunction

  // A preload for the pass is under way: an early one runs while the pass is presented and
  // before it is accepted, a late one after it was accepted into a free slot
  function automatic bit preloading(pass_rec p);
    if (!u_dut.pre.active) begin
      return 1'b0;
    end
    if (u_dut.pre.early) begin
      return !p.accepted && i_pass_valid && i_pass.id == p.pass.id;
    end
    return p.accepted && int'(u_dut.pre.slot) == p.slot;
  endfunction

  // Upset a bit inside the unit at the moment the fault needs
  task automatic inject_later(pass_rec p);
    int                     start;
    abx_acc_pkg::slot_idx_t slot;
    start = cycle;

    // Preload counters are upset during the pass's own preload, which may run before the
    // pass is accepted
    if (p.fault inside {FAULT_PRE_ROW, FAULT_PRE_SHADOW, FAULT_PRE_OUT, FAULT_PRE_ROW_HELD}) begin
      case (p.fault)
        FAULT_PRE_ROW, FAULT_PRE_SHADOW, FAULT_PRE_OUT: begin
          // Flip a preload counter bit once the pass's preload has issued a request
          int line;
          int bit_index;
          line = $urandom_range(0, ROW_LINES - 1);
          bit_index = (p.fault == FAULT_PRE_OUT) ? $urandom_range(0, $bits(u_dut.pre_out_r) - 1) :
              $urandom_range(0, $bits(u_dut.pre_row_r[0]) - 1);
          @(negedge i_clk);
          while (!(preloading(p) &&
                   (p.fault == FAULT_PRE_OUT ? u_dut.pre_out_r != '0 : u_dut.pre_row_r != '0)) &&
                 cycle - start < TIMEOUT) begin
            @(negedge i_clk);
          end
          case (p.fault)
            FAULT_PRE_ROW: u_dut.pre_row_r[line][bit_index] ^= 1'b1;
            FAULT_PRE_SHADOW: u_dut.pre_row_shadow_r[line][bit_index] ^= 1'b1;
            default: u_dut.pre_out_r[bit_index] ^= 1'b1;
          endcase
          $display("%s: line %0d bit %0d flipped at cycle %0d", p.fault.name(), line, bit_index,
                   cycle);
        end
        FAULT_PRE_ROW_HELD: begin
          // Flip the counter of the line whose read the scratchpad refuses, so the request
          // must hold while its counter changes
          int bit_index;
          int line;
          bit_index = $urandom_range(0, $bits(u_dut.pre_row_r[0]) - 1);
          @(negedge i_clk);
          while (!(preloading(p) && u_dut.o_pre_valid &&
                   !u_dut.i_pre_ready) && cycle - start < TIMEOUT) begin
            @(negedge i_clk);
          end
          line = int'(u_dut.pre_line);
          u_dut.pre_row_r[line][bit_index] ^= 1'b1;
          $display("%s: line %0d bit %0d flipped under a waiting read at cycle %0d", p.fault.name(),
                   line, bit_index, cycle);
        end
      endcase
      return;
    end

    while (!p.accepted && !p.aborted && cycle - start < TIMEOUT) @(posedge i_clk);
    if (p.aborted) begin
      return;
    end
    @(posedge i_clk);
    slot = abx_acc_pkg::slot_idx_t'(p.slot);
    case (p.fault)
      FAULT_TILE_PARITY: begin
        // Break the parity of the last entry of line 0 once lane 0 starts folding its half
        while (!lane0_folds(
            (LINE_VALS - 1) / HALF_COLS, slot
        ) && cycle - start < TIMEOUT) begin
          @(posedge i_clk);
        end
        @(negedge i_clk);
        flip_entry(1'b0, slot, LINE_VALS - 1, 3);
      end
      FAULT_FOLD: begin
        // Change a folded sum with its parity, so only the check after the fold sees it
        while (!(u_dut.g_lane[0].u_lane.verify.busy && u_dut.g_lane[0].u_lane.verify.slot == slot) &&
               cycle - start < TIMEOUT) begin
          @(posedge i_clk);
        end
        @(negedge i_clk);
        flip_entry(1'b0, slot, ARRAY_COLS - 1, 32);
        flip_entry(1'b0, slot, ARRAY_COLS - 1, 9);
      end
      FAULT_STASH_COL, FAULT_STASH_VALUE: begin
        // Flip a column or value bit of the head stash entry of the pass in one half of lane
        // 0. The entry layout is column, value, parity from the top.
        int bit_index;
        int entry;
        int half;
        bit_index = (p.fault == FAULT_STASH_COL) ? 33 + $urandom_range(0, HALF_IDX_W - 1) :
            $urandom_range(0, 32);
        half = $urandom_range(0, 1);
        @(negedge i_clk);
        if (half == 0) begin
          while (!(u_dut.g_lane[0].u_lane.g_half[0].u_half.stash_valid &&
                   u_dut.g_lane[0].u_lane.g_half[0].u_half.head_slot == slot) &&
                 cycle - start < TIMEOUT) begin
            @(negedge i_clk);
          end
          entry = int'(u_dut.g_lane[0].u_lane.g_half[0].u_half.u_stash.u_fifo.ctl.read_ptr);
          u_dut.g_lane[0].u_lane.g_half[0].u_half.u_stash.u_fifo.mem[entry][bit_index] ^= 1'b1;
        end else begin
          while (!(u_dut.g_lane[0].u_lane.g_half[1].u_half.stash_valid &&
                   u_dut.g_lane[0].u_lane.g_half[1].u_half.head_slot == slot) &&
                 cycle - start < TIMEOUT) begin
            @(negedge i_clk);
          end
          entry = int'(u_dut.g_lane[0].u_lane.g_half[1].u_half.u_stash.u_fifo.ctl.read_ptr);
          u_dut.g_lane[0].u_lane.g_half[1].u_half.u_stash.u_fifo.mem[entry][bit_index] ^= 1'b1;
        end
        $display("%s: lane 0 half %0d stash entry %0d bit %0d flipped at cycle %0d",
                 p.fault.name(), half, entry, bit_index, cycle);
      end
      default: begin
        // Break a parity bit while the tile is written back or streamed
        while (!(u_dut.u_slots.ctl.state[slot] inside {abx_acc_pkg::SL_WRITE, abx_acc_pkg::SL_STREAM}) &&
               cycle - start < TIMEOUT) begin
          @(posedge i_clk);
        end
        @(negedge i_clk);
        flip_entry(1'b1, slot, 0, 7);
      end
    endcase
  endtask

  // Count drained values that wait for their preload, to show the stash is exercised
  int late_values = 0;
  int stash_peak = 0;

  for (genvar r = 0; r < ARRAY_ROWS; r++) begin : g_watch
    for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_half
      always @(posedge i_clk) begin
        if (i_rst_n && u_dut.g_lane[r].u_lane.g_half[h].u_half.stash_valid &&
            !u_dut.g_lane[r].u_lane.g_half[h].u_half.stash_pop) begin
          late_values++;
        end
        if (i_rst_n && int'(u_dut.g_lane[r].u_lane.g_half[h].u_half.stash_count) > stash_peak) begin
          stash_peak = int'(u_dut.g_lane[r].u_lane.g_half[h].u_half.stash_count);
        end
      end
    end
  end

  // Abort a context as the error aggregator would, and release it once the unit is idle
  task automatic abort_ctx(ctx_t ctx);
    int start;
    @(negedge i_clk);
    i_ctx_abort[ctx] = 1'b1;
    job_stop[ctx] = 1'b1;
    foreach (issue_q[i]) begin
      if (issue_q[i].pass.ctx == ctx) issue_q[i].aborted = 1'b1;
    end
    foreach (inflight[i]) begin
      if (inflight[i].pass.ctx == ctx) inflight[i].aborted = 1'b1;
    end
    foreach (stream_q[i]) begin
      if (stream_q[i].pass.ctx == ctx) stream_q[i].aborted = 1'b1;
    end
    start = cycle;
    while (cycle - start < TIMEOUT) begin
      bit busy;
      busy = !o_ctx_idle[ctx];
      foreach (inflight[i]) begin
        if (inflight[i].pass.ctx == ctx) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge i_clk);
    end
    if (!o_ctx_idle[ctx]) begin
      outcome_bad++;
      $display("ERROR context %0d never went idle after its abort", ctx);
    end
    // Nothing more of the context can stream
    if (stream_q.size() > 0 && stream_q[0].aborted) begin
      stream_row  = 0;
      stream_beat = 0;
    end
    stream_q = stream_q.find(q) with (!q.aborted);
    @(negedge i_clk);
    i_ctx_abort[ctx] = 1'b0;
    foreach (tile_busy[t]) begin
      tile_busy[t] = 1'b0;
    end
  endtask

  // Wait until every pass queued so far is answered
  task automatic drain_passes(string name);
    int start;
    start = cycle;
    while ((issue_q.size() > 0 || inflight.size() > 0 || stream_q.size() > 0) &&
           cycle - start < TIMEOUT) begin
      @(posedge i_clk);
    end
    if (issue_q.size() > 0 || inflight.size() > 0 || stream_q.size() > 0) begin
      outcome_bad++;
      $display("ERROR %s: %0d passes queued, %0d in flight, %0d streams left at the time-out",
               name, issue_q.size(), inflight.size(), stream_q.size());
    end
  endtask

  // One job: a super-tile of tiles_m x tiles_n tiles over k_steps K steps. A fault goes
  // into the first tile of the last row band at step fault_step.
  task automatic run_job(ctx_t ctx, fmt_in_e fmt, int tiles_m, int tiles_n, int rows_last,
                         int cols_last, int k_steps, int k_last, fault_e fault, int fault_step);
    int m0;
    int n0;
    m0 = $urandom_range(0, 100) * SUPER_M;
    n0 = $urandom_range(0, 100) * SUPER_N;
    for (int s = 0; s < k_steps; s++) begin
      int k_len;
      k_len = (s == k_steps - 1) ? k_last : K_STEP;
      for (int tm = 0; tm < tiles_m; tm++) begin
        for (int tn = 0; tn < tiles_n; tn++) begin
          pass_rec p;
          int tile;
          tile = tm * TILES_N + tn;
          p = make_pass(
              ctx,
              fmt,
              tile,
              (tm == tiles_m - 1) ? rows_last : ARRAY_ROWS,
              (tn == tiles_n - 1) ? cols_last : ARRAY_COLS,
              k_len,
              s == 0,
              s == k_steps - 1,
              m0,
              n0,
              s == k_steps - 1 && tn == tiles_n - 1,
              s == k_steps - 1 && tm == tiles_m - 1 && tn == tiles_n - 1
          );
          if (fault != FAULT_NONE && tm == tiles_m - 1 && tn == 0 && s == fault_step) begin
            p.fault = fault;
            p.fault_row = $urandom_range(0, int'(p.pass.rows) - 1);
            p.fault_col = (fault_col_pick >= 0) ? fault_col_pick :
                $urandom_range(0, ARRAY_COLS - 1);
            if (fault == FAULT_POISON) begin
              poison_line[psum_addr(tile, int'(p.pass.rows)-1, 0)] = 1'b1;
            end
          end
          if (job_stop[ctx]) begin
            return;
          end
          issue(p, 1'b0);
          if (p.expect_bad) begin
            fork
              retry_later(p);
            join_none
          end
        end
      end
    end
  endtask

  // Retry a bad pass once with the same values
  task automatic retry_later(pass_rec p);
    pass_rec again;
    while (!p.done && !p.aborted) @(posedge i_clk);
    if (p.aborted) begin
      return;
    end
    again = new p;
    again.fault = FAULT_NONE;
    again.done = 1'b0;
    again.accepted = 1'b0;
    again.pass.retry = 1'b1;
    issue(again, 1'b1);
  endtask

  initial begin
    cvt_valid = 1'b0;
    cvt_value = '0;
    cvt_exponent = '0;
    i_ctx_abort = '0;
    i_skip_valid = 1'b0;
    i_skip_seq = '0;
    i_drain = '0;
    i_chk = '0;
    i_arr_err = '0;
    i_mx_valid = 1'b0;
    i_mx = '0;
    tile_busy = '{default: 1'b0};
    job_stop = '{default: 1'b0};
    if ($test$plusargs("seed")) begin
      int seed;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end

    // Start the partial-sum region with junk
    for (int l = 0; l < TILES * PSUM_TILE_LINES; l++) begin
      mem[PSUM_BASE+l] = {LINE_W / 32{$urandom}};
    end

    repeat (5) @(posedge i_clk);
    i_rst_n = 1'b1;
    repeat (5) @(posedge i_clk);

    if (FP_ENABLE) begin
      run_cvt(100000);
    end
    run_tests();
    $display("tb_acc: %0d half-lane cycles with a value waiting, stash peak %0d of %0d",
             late_values, stash_peak, abx_acc_pkg::HALF_STASH_DEPTH);
    $display("DONE tb_acc");
    $finish;
  end

  `include "tb_acc_tests.svh"

  // Stop a run that hangs. A mutant row may scale the limit down (+limit_scale),
  // because the unmutated run ends at one hundredth of the default.
  initial begin
    longint unsigned scale;
    scale = 400;
    void'($value$plusargs("limit_scale=%d", scale));
    #(64'(TIMEOUT) * scale);
    $display("FAIL tb_acc timed out");
    $finish;
  end

endmodule
