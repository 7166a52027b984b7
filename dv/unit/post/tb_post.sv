// Post-processing unit testbench

module tb_post;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  import "DPI-C" function int unsigned abx_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned abx_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned abx_fp32_from_fixed(
    input longint value,
    input int exponent
  );
  import "DPI-C" function int abx_e4m3_fixed(input byte unsigned code);
  import "DPI-C" function int unsigned post_ref_value(
    input int unsigned format,
    input int unsigned clamp_low,
    input int unsigned clamp_high,
    input int unsigned value,
    input int is_integer,
    input int unsigned scale,
    input int unsigned bias
  );

  localparam int unsigned LINE_VALS = LINE_BYTES / 4;
  localparam int unsigned ARITH_COUNT = 200000;
  localparam int unsigned TIMEOUT = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #5 i_clk = !i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  // Report one named check
  function automatic void report(string name, int bad);
    if (bad == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s (%0d mismatches)", name, bad);
    end
  endfunction

  // FP32 operands that hit the corner cases
  function automatic logic [31:0] corner_value();
    logic [31:0] v;
    int pick;
    pick = $urandom_range(0, 15);
    case (pick)
      0: v = 32'h0000_0000;
      1: v = 32'h8000_0000;
      2: v = 32'h7f80_0000;
      3: v = 32'hff80_0000;
      4: v = 32'h7fc0_0000 | ($urandom & 32'h003f_ffff);
      5: v = 32'h0000_0001;
      6: v = 32'h007f_ffff;
      7: v = 32'h0080_0000;
      8: v = 32'h7f7f_ffff;
      9: v = 32'h3f80_0000;
      10: v = {$urandom_range(0, 1) == 1, 8'd0, 23'($urandom)};
      11: v = {$urandom_range(0, 1) == 1, 8'($urandom_range(1, 30)), 23'($urandom)};
      12: v = {$urandom_range(0, 1) == 1, 8'($urandom_range(225, 254)), 23'($urandom)};
      13: v = {$urandom_range(0, 1) == 1, 8'($urandom_range(110, 145)), 23'($urandom)};
      default: v = $urandom;
    endcase
    return v;
  endfunction

  // A second operand close to the first, for cancellation and carries
  function automatic logic [31:0] partner(logic [31:0] a);
    int pick;
    pick = $urandom_range(0, 5);
    case (pick)
      0: return a ^ 32'h8000_0000;
      1: return (a ^ 32'h8000_0000) + 32'($urandom_range(0, 3));
      2: return a + 32'($urandom_range(0, 2));
      3: return {a[31:23] - 9'($urandom_range(0, 30)), 23'($urandom)};
      4: return {~a[31], a[30:23] - 8'($urandom_range(0, 2)), 23'($urandom)};
      default: return corner_value();
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // FP32 adder and multiplier against the reference model
  // ---------------------------------------------------------------------------
  logic        arith_valid;
  logic [31:0] arith_a;
  logic [31:0] arith_b;
  logic        add_valid;
  logic [31:0] add_sum;
  logic        mul_valid;
  logic [31:0] mul_product;

  abx_acc_fp_add #(
      .TAG_W(1)
  ) u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arith_valid),
      .i_a    (arith_a),
      .i_b    (arith_b),
      .i_tag  (1'b0),
      .o_valid(add_valid),
      .o_sum  (add_sum),
      .o_tag  ()
  );

  abx_post_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (arith_valid),
      .i_a      (arith_a),
      .i_b      (arith_b),
      .o_valid  (mul_valid),
      .o_product(mul_product)
  );

  logic [31:0] add_expect[$];
  logic [31:0] mul_expect[$];
  logic [63:0] add_ops[$];
  logic [63:0] mul_ops[$];
  int add_bad = 0;
  int mul_bad = 0;
  int add_seen = 0;
  int mul_seen = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && add_valid) begin
      logic [31:0] want;
      logic [63:0] ops;
      want = add_expect.pop_front();
      ops  = add_ops.pop_front();
      add_seen++;
      if (add_sum !== want) begin
        add_bad++;
        if (add_bad <= 10) begin
          $display("ERROR add %08h + %08h: got %08h, want %08h at %0d", ops[63:32], ops[31:0],
                   add_sum, want, add_seen);
        end
      end
    end
    if (i_rst_n && mul_valid) begin
      logic [31:0] want;
      logic [63:0] ops;
      want = mul_expect.pop_front();
      ops  = mul_ops.pop_front();
      mul_seen++;
      if (mul_product !== want) begin
        mul_bad++;
        if (mul_bad <= 10) begin
          $display("ERROR mul %08h * %08h: got %08h, want %08h", ops[63:32], ops[31:0],
                   mul_product, want);
        end
      end
    end
  end

  task automatic run_arith();
    $display("tb_post: %0d adder and multiplier operand pairs", ARITH_COUNT);
    for (int i = 0; i < ARITH_COUNT; i++) begin
      logic [31:0] a;
      logic [31:0] b;
      a = corner_value();
      b = ($urandom_range(0, 1) == 1) ? partner(a) : corner_value();
      if ($urandom_range(0, 1) == 1) begin
        {a, b} = {b, a};
      end
      arith_valid <= 1'b1;
      arith_a <= a;
      arith_b <= b;
      add_expect.push_back(abx_fp32_add(a, b));
      mul_expect.push_back(abx_fp32_mul(a, b));
      add_ops.push_back({a, b});
      mul_ops.push_back({a, b});
      @(posedge i_clk);
    end
    arith_valid <= 1'b0;
    repeat (10) @(posedge i_clk);
    report("fp32 adder", add_bad + ((add_seen == ARITH_COUNT) ? 0 : 1));
    report("fp32 multiplier", mul_bad + ((mul_seen == ARITH_COUNT) ? 0 : 1));
  endtask

  // ---------------------------------------------------------------------------
  // Post-processing unit
  // ---------------------------------------------------------------------------
  logic                   i_in_valid;
  logic                   o_in_ready;
  acc_out_t               i_in;
  job_t     [NUM_CTX-1:0] i_job;
  logic                   o_sp_valid;
  logic                   i_sp_ready;
  sp_req_t                o_sp_req;
  logic                   i_sp_rsp_valid;
  sp_rsp_t                i_sp_rsp;
  logic                   o_rb_valid;
  logic                   i_rb_ready;
  rb_t                    o_rb;
  logic                   i_slot_free_valid;
  logic                   i_slot_free;
  logic                   o_vec_release_valid;
  logic                   o_vec_release_half;
  logic     [NUM_CTX-1:0] i_ctx_abort;
  logic     [NUM_CTX-1:0] o_ctx_idle;
  logic                   o_err_valid;
  job_err_t               o_err;

  abx_post u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_in_valid         (i_in_valid),
      .o_in_ready         (o_in_ready),
      .i_in               (i_in),
      .i_job              (i_job),
      .o_sp_valid         (o_sp_valid),
      .i_sp_ready         (i_sp_ready),
      .o_sp_req           (o_sp_req),
      .i_sp_rsp_valid     (i_sp_rsp_valid),
      .i_sp_rsp           (i_sp_rsp),
      .o_rb_valid         (o_rb_valid),
      .i_rb_ready         (i_rb_ready),
      .o_rb               (o_rb),
      .i_slot_free_valid  (i_slot_free_valid),
      .i_slot_free        (i_slot_free),
      .o_vec_release_valid(o_vec_release_valid),
      .o_vec_release_half (o_vec_release_half),
      .i_ctx_abort        (i_ctx_abort),
      .o_ctx_idle         (o_ctx_idle),
      .o_err_valid        (o_err_valid),
      .o_err              (o_err)
  );

  // Scratchpad: fixed read latency, random acceptance, poison on marked lines
  line_t   mem               [int];
  bit      poison_line       [int];
  int      sp_ready_pct = 80;
  logic    rsp_valid_q       [SPAD_RD_LAT];
  sp_rsp_t rsp_q             [SPAD_RD_LAT];
  int      slot_guard        [          2];
  int      stray_writes = 0;
  int      poison_reads = 0;

  function automatic line_t read_line(int addr);
    return mem.exists(addr) ? mem[addr] : '0;
  endfunction

  function automatic int slot_of(int addr);
    if (addr >= STAGE_BASE && addr < STAGE_BASE + 2 * STAGE_SLOT_LINES) begin
      return (addr - STAGE_BASE) / STAGE_SLOT_LINES;
    end
    return -1;
  endfunction

  always @(posedge i_clk) begin
    i_sp_ready <= ($urandom_range(0, 99) < sp_ready_pct);
  end

  always @(posedge i_clk) begin
    sp_rsp_t rsp;
    for (int i = SPAD_RD_LAT - 1; i > 0; i--) begin
      rsp_valid_q[i] <= rsp_valid_q[i-1];
      rsp_q[i] <= rsp_q[i-1];
    end
    rsp_valid_q[0] <= 1'b0;
    if (i_rst_n && o_sp_valid && i_sp_ready) begin
      int addr;
      addr = int'(o_sp_req.addr);
      if (o_sp_req.we) begin
        line_t old;
        int slot;
        old = read_line(addr);
        for (int c = 0; c < CW_PER_LINE; c++) begin
          if (o_sp_req.cw_en[c]) begin
            old[64*c+:64] = o_sp_req.wdata[64*c+:64];
          end
        end
        mem[addr] = old;
        slot = slot_of(addr);
        if (slot < 0 || slot_guard[slot] != 0) begin
          stray_writes++;
          $display("ERROR write to line %0d outside a slot post owns", addr);
        end
      end else begin
        rsp.poison = poison_line.exists(addr);
        rsp.corrected = 1'b0;
        rsp.rdata = read_line(addr);
        if (rsp.poison) begin
          poison_reads++;
        end
        rsp_valid_q[0] <= 1'b1;
        rsp_q[0] <= rsp;
      end
    end
  end

  assign i_sp_rsp_valid = rsp_valid_q[SPAD_RD_LAT-1] && i_rst_n;
  assign i_sp_rsp = rsp_q[SPAD_RD_LAT-1];

  // Row blocks as the testbench expects them
  typedef struct {
    int          ctx;
    int          m0;
    int          rows;
    int          n0;
    int          cols;
    int          half;
    int          oe;
    fmt_out_e    out_fmt;
    bit          job_last;
    bit          check_data;
    bit          release_vec;
    logic [31:0] value[][];
  } block_t;

  block_t   expect_q           [$];
  acc_out_t beat_q             [$];
  int       beat_block_q       [$];
  int       blocks_sent = 0;
  int       blocks_checked = 0;
  int       data_bad = 0;
  int       field_bad = 0;
  int       dropped_ctx = -1;
  int       rb_ready_pct = 70;

  function automatic logic [31:0] fp_operand();
    return corner_value();
  endfunction

  // FP32 values at and beside the rounding ties and saturation points of INT8 and E4M3
  function automatic logic [31:0] boundary_value();
    logic [31:0] v;
    case ($urandom_range(
        0, 2
    ))
      0: v = abx_fp32_from_fixed(2 * ($urandom_range(0, 270) - 135) + 1, -1);
      1: begin
        byte unsigned code;
        code = 8'($urandom_range(0, 125));
        v = abx_fp32_from_fixed(longint'(abx_e4m3_fixed(code)) + longint'(abx_e4m3_fixed(code + 1)),
                                -10);
      end
      default: v = abx_fp32_from_fixed($urandom_range(440, 520), 0);
    endcase
    if ($urandom_range(0, 1) == 1) begin
      v[31] = 1'b1;
    end
    case ($urandom_range(
        0, 3
    ))
      0: v = v + 1;
      1: v = v - 1;
      default: ;
    endcase
    return v;
  endfunction

  bit boundary_mode = 1'b0;

  // An accumulated value: INT32 or FP32 bits
  function automatic logic [31:0] acc_value(bit is_fp);
    if (is_fp && boundary_mode) begin
      return boundary_value();
    end
    if (!is_fp) begin
      case ($urandom_range(
          0, 5
      ))
        0: return 32'h8000_0000;
        1: return 32'h7fff_ffff;
        2: return 32'($signed($urandom_range(0, 600)) - 300);
        3: return 32'($signed($urandom_range(0, 2000000)) - 1000000);
        default: return $urandom;
      endcase
    end
    return corner_value();
  endfunction

  // Random job configuration for a context
  task automatic config_job(int ctx, bit is_fp_in);
    fmt_word_t fmt;
    @(negedge i_clk);
    fmt = '0;
    fmt.in_fmt = is_fp_in ? FMT_E4M3 : FMT_INT8;
    fmt.out_fmt = fmt_out_e'($urandom_range(0, 3));
    if (fmt.out_fmt == OUT_INT32 && is_fp_in) begin
      fmt.out_fmt = OUT_FP32;
    end
    if (fmt.out_fmt != OUT_INT32) begin
      fmt.act = act_e'($urandom_range(0, 2));
      fmt.bias_en = $urandom_range(0, 1);
      fmt.scale_en = $urandom_range(0, 1);
    end
    i_job[ctx] = '0;
    i_job[ctx].cmd.fmt = fmt;
    i_job[ctx].cmd.clamp_lo = ($urandom_range(0, 3) == 0) ?
        corner_value() : {1'b1, 8'($urandom_range(120, 135)), 23'($urandom)};
    i_job[ctx].cmd.clamp_hi = ($urandom_range(0, 3) == 0) ?
        corner_value() : {1'b0, 8'($urandom_range(120, 135)), 23'($urandom)};
  endtask

  // Expected staging byte of one output
  function automatic logic [31:0] expect_value(int ctx, logic [31:0] value, bit is_fp, int col,
                                               int half);
    fmt_word_t fmt;
    logic [31:0] bias;
    logic [31:0] scale;
    fmt = i_job[ctx].cmd.fmt;
    bias = read_line(VEC_BASE + half * 2 * VEC_LINES + col / LINE_VALS) [32*(col%LINE_VALS)+:32];
    scale = read_line(VEC_BASE + half * 2 * VEC_LINES + VEC_LINES + col / LINE_VALS) [
        32*(col%LINE_VALS)+:32];
    return post_ref_value(
        32'(fmt),
        i_job[ctx].cmd.clamp_lo,
        i_job[ctx].cmd.clamp_hi,
        value,
        is_fp ? 0 : 1,
        scale,
        bias
    );
  endfunction

  // Beats of one row block, grouped by tile
  typedef acc_out_t tile_beats_t[$];
  tile_beats_t block_tiles[];

  // Build one row block: its beats in tile order and the expected outputs. The row block is
  // the last of its super-tile, so post releases its vector half.
  task automatic make_block(int ctx, bit is_fp, int half, bit job_last, bit check_data, int rows,
                            int cols);
    int m0;
    int n0;
    m0 = $urandom_range(0, 200) * ARRAY_ROWS;
    n0 = $urandom_range(0, 200) * SUPER_N;
    i_job[ctx].cmd.m = 16'(m0 + rows);
    i_job[ctx].cmd.n = 16'(n0 + cols);
    build_block(ctx, is_fp, half, job_last, check_data, m0, rows, n0, cols, 1'b1);
    foreach (block_tiles[t]) begin
      foreach (block_tiles[t][b]) begin
        beat_q.push_back(block_tiles[t][b]);
        beat_block_q.push_back(blocks_sent - 1);
      end
    end
  endtask

  // Build the beats and expected outputs of one row block into block_tiles
  task automatic build_block(int ctx, bit is_fp, int half, bit job_last, bit check_data, int m0,
                             int rows, int n0, int cols, bit fill_vec);
    block_t blk;
    int tiles;
    int m_left;
    fmt_word_t fmt;
    fmt = i_job[ctx].cmd.fmt;
    m_left = int'(i_job[ctx].cmd.m) - m0;
    blk.ctx = ctx;
    blk.m0 = m0;
    blk.rows = rows;
    blk.n0 = n0;
    blk.cols = cols;
    blk.release_vec = (fmt.bias_en || fmt.scale_en) &&
        (m_left <= ARRAY_ROWS || (m0 + ARRAY_ROWS) % SUPER_M == 0);
    blk.half = half;
    blk.out_fmt = i_job[ctx].cmd.fmt.out_fmt;
    blk.oe = int'(out_bytes(blk.out_fmt));
    blk.job_last = job_last;
    blk.check_data = check_data;
    blk.value = new[rows];
    foreach (blk.value[r]) begin
      blk.value[r] = new[cols];
    end

    // Fill the vector half with fresh values
    if (fill_vec) begin
      for (int l = 0; l < 2 * VEC_LINES; l++) begin
        line_t line;
        for (int v = 0; v < LINE_VALS; v++) begin
          line[32*v+:32] = fp_operand();
        end
        mem[VEC_BASE+half*2*VEC_LINES+l] = line;
      end
    end

    tiles = (cols + ARRAY_COLS - 1) / ARRAY_COLS;
    block_tiles = new[tiles];
    for (int t = 0; t < tiles; t++) begin
      int tile_cols;
      tile_cols = (cols - t * ARRAY_COLS < ARRAY_COLS) ? cols - t * ARRAY_COLS : ARRAY_COLS;
      for (int r = 0; r < rows; r++) begin
        for (int b = 0; b * POST_LANES < tile_cols; b++) begin
          acc_out_t beat;
          int first;
          int count;
          first = t * ARRAY_COLS + b * POST_LANES;
          count = (tile_cols - b * POST_LANES < POST_LANES) ? tile_cols - b * POST_LANES : POST_LANES;
          beat = '0;
          beat.ctx = ctx_t'(ctx);
          beat.is_fp = is_fp;
          beat.m = 16'(blk.m0 + r);
          beat.n0 = 16'(blk.n0 + first);
          beat.count = (POST_W + 1)'(count);
          beat.vec_half = half[0];
          beat.row_last = (b + 1) * POST_LANES >= tile_cols;
          beat.tile_last = beat.row_last && r == rows - 1;
          beat.job_last = beat.tile_last && t == tiles - 1 && job_last;
          for (int v = 0; v < POST_LANES; v++) begin
            beat.data[v] = (v < count) ? acc_value(is_fp) : $urandom;
          end
          for (int v = 0; v < count; v++) begin
            blk.value[r][first+v] = expect_value(ctx, beat.data[v], is_fp, first + v, half);
          end
          block_tiles[t].push_back(beat);
        end
      end
    end
    expect_q.push_back(blk);
    blocks_sent++;
  endtask

  // The empty beat that the accumulator sends for a bad pass of the last K step
  function automatic acc_out_t open_beat(acc_out_t first);
    acc_out_t beat;
    beat = first;
    beat.count = '0;
    beat.row_last = 1'b0;
    beat.tile_last = 1'b0;
    beat.job_last = 1'b0;
    beat.data = {POST_LANES{32'($urandom)}};
    return beat;
  endfunction

  // Paced beats: each tile's beats become ready when its pass ends, and are then sent as
  // fast as post takes them
  typedef struct {
    acc_out_t beat;
    longint   due;
    int       tile;
  } paced_beat_t;

  // Memory latency of the store in a paced run, as in the rate targets
  localparam int STORE_LATENCY = 250;

  // Pass length of a paced run: a K step at one K pair a cycle. The small build's 32-cycle
  // pass is within a few cycles of post's own time for an 8 x 8 tile with bias and scale (16
  // beats and a vector fill), which counts as post-bound, so it is paced at one K a cycle.
  localparam int PACED_PASS = (BUILD_NAME == "small") ? K_STEP : K_STEP / 2;

  paced_beat_t paced_q           [$];
  int          paced_tile = -1;
  longint      tile_deadline     [$];
  longint      tile_last_take    [$];
  bit          paced_store = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n && i_in_valid && o_in_ready && paced_tile >= 0) begin
      tile_last_take[paced_tile] = cycle;
    end
  end

  // Drive beats with random gaps; drop a context's beats while it is aborted
  initial begin
    i_in_valid = 1'b0;
    i_in = '0;
    wait (i_rst_n);
    forever begin
      @(posedge i_clk);
      if (i_in_valid && o_in_ready) begin
        i_in_valid <= 1'b0;
      end
      if ((!i_in_valid || o_in_ready) && paced_q.size() > 0) begin
        if (cycle >= paced_q[0].due) begin
          paced_beat_t next;
          next = paced_q.pop_front();
          i_in_valid <= 1'b1;
          i_in <= next.beat;
          paced_tile <= next.tile;
        end else begin
          paced_tile <= -1;
        end
      end else if ((!i_in_valid || o_in_ready) && beat_q.size() > 0 && $urandom_range(0, 9) < 8) begin
        acc_out_t beat;
        beat = beat_q.pop_front();
        void'(beat_block_q.pop_front());
        while (i_ctx_abort[beat.ctx] && beat_q.size() > 0) begin
          beat = beat_q.pop_front();
          void'(beat_block_q.pop_front());
        end
        if (!i_ctx_abort[beat.ctx]) begin
          i_in_valid <= 1'b1;
          i_in <= beat;
        end
        paced_tile <= -1;
      end
    end
  end

  // Check each handed row block against its expected outputs, then free the slot later
  initial begin
    i_rb_ready = 1'b0;
    i_slot_free_valid = 1'b0;
    i_slot_free = 1'b0;
    slot_guard = '{0, 0};
    wait (i_rst_n);
    forever begin
      @(posedge i_clk);
      i_rb_ready <= ($urandom_range(0, 99) < rb_ready_pct);
      if (o_rb_valid && i_rb_ready) begin
        block_t blk;
        int oe;
        rb_t rb;
        rb = o_rb;
        while (expect_q.size() > 0 && expect_q[0].ctx == dropped_ctx) begin
          void'(expect_q.pop_front());
        end
        if (expect_q.size() == 0) begin
          field_bad++;
          $display("ERROR unexpected row block for context %0d", rb.ctx);
        end else begin
          blk = expect_q.pop_front();
          oe  = blk.oe;
          if (int'(rb.ctx) != blk.ctx || int'(rb.m0) != blk.m0 || int'(rb.rows) != blk.rows ||
              int'(rb.n0) != blk.n0 || int'(rb.cols) != blk.cols || rb.job_last != blk.job_last ||
              rb.out_fmt != blk.out_fmt) begin
            field_bad++;
            $display("ERROR row block fields: ctx %0d m0 %0d rows %0d n0 %0d cols %0d last %0b",
                     rb.ctx, rb.m0, rb.rows, rb.n0, rb.cols, rb.job_last);
            $display("ERROR expected: ctx %0d m0 %0d rows %0d n0 %0d cols %0d last %0b", blk.ctx,
                     blk.m0, blk.rows, blk.n0, blk.cols, blk.job_last);
          end
          if (blk.release_vec) begin
            release_q.push_back(blk.half);
          end
          if (blk.check_data) begin
            for (int r = 0; r < blk.rows; r++) begin
              for (int c = 0; c < blk.cols; c++) begin
                int byte_index;
                int line;
                logic [31:0] got;
                byte_index = c * oe;
                line = STAGE_BASE + int'(rb.slot) * STAGE_SLOT_LINES + r * STAGE_ROW_LINES +
                    byte_index / LINE_BYTES;
                got = read_line(line) [8*(byte_index%LINE_BYTES)+:32];
                if (oe == 1) begin
                  got = {24'd0, got[7:0]};
                end
                if (got !== blk.value[r][c]) begin
                  data_bad++;
                  if (data_bad <= 10) begin
                    $display("ERROR block %0d ctx %0d row %0d col %0d out %0d: got %08h want %08h",
                             blocks_checked, blk.ctx, r, c, blk.out_fmt, got, blk.value[r][c]);
                  end
                end
              end
            end
          end
          blocks_checked++;
        end
        slot_guard[rb.slot] = 1;
        free_slot_q.push_back(rb.slot);
        // A paced run takes the store's time: one line a cycle after the first response
        if (paced_store) begin
          free_due_q.push_back(cycle + STORE_LATENCY +
                               blk.rows * ((blk.cols * oe + LINE_BYTES - 1) / LINE_BYTES));
        end else begin
          free_due_q.push_back(cycle + $urandom_range(1, 40));
        end
      end
    end
  end

  // Vector halves are released once each, after the last row block of their super-tile
  int release_q[$];
  int release_bad = 0;
  int releases = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && o_vec_release_valid) begin
      releases++;
      if (release_q.size() == 0) begin
        release_bad++;
        $display("ERROR vector half %0d released with no row block handed", o_vec_release_half);
      end else begin
        int half;
        half = release_q.pop_front();
        if (int'(o_vec_release_half) != half) begin
          release_bad++;
          $display("ERROR vector half %0d released, expected %0d", o_vec_release_half, half);
        end
      end
    end
  end

  // Give slots back like the store would: scribble over them, then free them
  int unsigned free_due_q [$];
  logic        free_slot_q[$];

  always @(posedge i_clk) begin
    i_slot_free_valid <= 1'b0;
    if (free_due_q.size() > 0 && free_due_q[0] <= cycle) begin
      logic slot;
      slot = free_slot_q.pop_front();
      void'(free_due_q.pop_front());
      for (int l = 0; l < STAGE_SLOT_LINES; l++) begin
        mem[STAGE_BASE+int'(slot)*STAGE_SLOT_LINES+l] = {LINE_W / 32{$urandom}};
      end
      slot_guard[slot] = 0;
      i_slot_free_valid <= 1'b1;
      i_slot_free <= slot;
    end
  end

  // Count errors reported by the unit
  int       err_count = 0;
  job_err_t err_last;

  always @(posedge i_clk) begin
    if (i_rst_n && o_err_valid) begin
      err_count++;
      err_last = o_err;
    end
  end

  task automatic wait_blocks(int count, string name);
    int start;
    start = cycle;
    while (blocks_checked < count && cycle - start < TIMEOUT) @(posedge i_clk);
    if (blocks_checked < count) begin
      $display("ERROR %s: only %0d of %0d row blocks arrived", name, blocks_checked, count);
      $display(
          "ERROR state: beats %0d head %b need %b hit %b fill %b credit %0d out %b slots %p done %b acc %b wq %0d",
          beat_q.size(), u_dut.head_valid, u_dut.need, u_dut.hit, u_dut.fill_wait_r, u_dut.credit_r,
          u_dut.out_valid, u_dut.slot_state_r, u_dut.slot_done, u_dut.acc_valid_r, u_dut.wq_count);
      $display(
          "ERROR fill: req %b presented %b was_fill %b valid %b kind %b tag %h vtag %p vvalid %b",
          u_dut.fill_req_r, u_dut.sp_presented_r, u_dut.sp_was_fill_r, o_sp_valid,
          u_dut.fill_kind_r, u_dut.fill_tag_r, u_dut.vec_tag_r, u_dut.vec_valid_r);
      errors++;
    end
  endtask

  // Random row blocks over every output format and activation
  task automatic run_random(string name, int count, bit full);
    int bad_before;
    int fields_before;
    bad_before = data_bad;
    fields_before = field_bad;
    for (int i = 0; i < count; i++) begin
      int ctx;
      int rows;
      int cols;
      bit is_fp;

      // A vector half is rewritten only after the block before that used it is handed
      wait_blocks(blocks_sent - 1, name);

      // Reconfigure only a context with nothing in flight
      ctx = $urandom_range(0, NUM_CTX - 1);
      foreach (expect_q[j]) begin
        if (expect_q[j].ctx == ctx) begin
          ctx = (ctx + 1) % NUM_CTX;
        end
      end
      is_fp = FP_ENABLE && ($urandom_range(0, 1) == 1);
      config_job(ctx, is_fp);
      rows = full ? ARRAY_ROWS : $urandom_range(1, ARRAY_ROWS);
      cols = full ? SUPER_N : $urandom_range(1, SUPER_N);
      make_block(ctx, is_fp, blocks_sent % 2, $urandom_range(0, 3) == 0, 1'b1, rows, cols);
    end
    wait_blocks(blocks_sent, name);
    report(name, data_bad - bad_before + field_bad - fields_before);
  endtask

  // A tile that is not the last of its row block comes back late, after the rest of the band
  // and after the first tiles of the next row block, as a retried pass would. Its bad first
  // pass left an empty beat in its place. The next row block belongs to the same job or to
  // another context.
  task automatic run_retry(int count);
    int bad_before;
    bad_before = data_bad + field_bad;
    for (int i = 0; i < count; i++) begin
      int ctx_a;
      int ctx_b;
      bit same;
      int m0;
      int n0;
      int rows_b;
      int cols;
      int late;
      int early;
      int half_a;
      int half_b;
      acc_out_t first_q[$];
      acc_out_t late_q[$];
      acc_out_t second_q[$];

      wait_blocks(blocks_sent, "retried tiles");
      same  = $urandom_range(0, 1) == 1;
      ctx_a = $urandom_range(0, NUM_CTX - 1);
      ctx_b = same ? ctx_a : (ctx_a + 1 + $urandom_range(0, NUM_CTX - 2)) % NUM_CTX;
      config_job(ctx_a, FP_ENABLE && ($urandom_range(0, 1) == 1));
      if (!same) begin
        config_job(ctx_b, 1'b0);
      end

      // Row block A is not the last of its super-tile when B follows it in the same one
      m0 = $urandom_range(0, 100) * SUPER_M +
          $urandom_range(0, SUPER_M / ARRAY_ROWS - 2) * ARRAY_ROWS;
      n0 = $urandom_range(0, 100) * SUPER_N;
      rows_b = $urandom_range(1, ARRAY_ROWS);
      cols = (i % 4 == 0) ? $urandom_range(1, ARRAY_COLS) : $urandom_range(1, SUPER_N);
      // Another job's B follows a row block A that ends its super-tile, since the vector
      // half of a super-tile is reused only after its last row block
      i_job[ctx_a].cmd.m = 16'(m0 + ARRAY_ROWS + (same ? rows_b : 0));
      i_job[ctx_a].cmd.n = 16'(n0 + cols);
      half_a = blocks_sent % 2;
      build_block(ctx_a, i_job[ctx_a].cmd.fmt.in_fmt == FMT_E4M3, half_a, 1'b0, 1'b1, m0,
                  ARRAY_ROWS, n0, cols, 1'b1);
      late = (block_tiles.size() > 1) ? $urandom_range(0, block_tiles.size() - 2) : 0;
      foreach (block_tiles[t]) begin
        if (t == late) begin
          first_q.push_back(open_beat(block_tiles[t][0]));
          late_q = block_tiles[t];
        end else begin
          foreach (block_tiles[t][b]) first_q.push_back(block_tiles[t][b]);
        end
      end

      // Row block B: the next of the same job on the same vector half, or another job
      if (same) begin
        half_b = half_a;
        build_block(ctx_b, i_job[ctx_b].cmd.fmt.in_fmt == FMT_E4M3, half_b, 1'b1, 1'b1,
                    m0 + ARRAY_ROWS, rows_b, n0, cols, 1'b0);
      end else begin
        int m0_b;
        int n0_b;
        half_b = 1 - half_a;
        m0_b = $urandom_range(0, 200) * ARRAY_ROWS;
        n0_b = $urandom_range(0, 200) * SUPER_N;
        i_job[ctx_b].cmd.m = 16'(m0_b + rows_b);
        i_job[ctx_b].cmd.n = 16'(n0_b + cols);
        build_block(ctx_b, 1'b0, half_b, 1'b1, 1'b1, m0_b, rows_b, n0_b, cols, 1'b1);
      end
      // The accumulator streams whole tiles, so the late tile arrives between two of B's
      early = 0;
      foreach (block_tiles[t]) begin
        foreach (block_tiles[t][b]) second_q.push_back(block_tiles[t][b]);
        if (t < $urandom_range(0, block_tiles.size())) early = second_q.size();
      end

      // A's band, then B's first tiles, then A's late tile, then the rest of B
      foreach (first_q[j]) begin
        beat_q.push_back(first_q[j]);
        beat_block_q.push_back(blocks_sent - 2);
      end
      for (int j = 0; j < early; j++) begin
        beat_q.push_back(second_q[j]);
        beat_block_q.push_back(blocks_sent - 1);
      end
      foreach (late_q[j]) begin
        beat_q.push_back(late_q[j]);
        beat_block_q.push_back(blocks_sent - 2);
      end
      for (int j = early; j < second_q.size(); j++) begin
        beat_q.push_back(second_q[j]);
        beat_block_q.push_back(blocks_sent - 1);
      end
    end
    wait_blocks(blocks_sent, "retried tiles");
    report("retried tile completes its row block in order", data_bad + field_bad - bad_before);
  endtask

  // Two super-tiles of full row blocks whose tiles end a pass every PACED_PASS cycles, so
  // every tile must be taken before the next one is ready
  task automatic run_paced();
    int     bad_before;
    int     pass_cycles;
    int     late;
    longint worst;
    longint start;
    int     tiles;
    paced_beat_t built[$];
    bad_before = data_bad + field_bad;
    pass_cycles = PACED_PASS;
    wait_blocks(blocks_sent, "paced tiles");
    paced_store = 1'b1;
    tile_deadline.delete();
    tile_last_take.delete();
    tiles = 0;
    for (int st = 0; st < 2; st++) begin
      int ctx;
      int m0;
      int n0;
      ctx = 2 + st;
      config_job(ctx, FP_ENABLE && st == 1);
      i_job[ctx].cmd.fmt.out_fmt = (st == 0) ? OUT_FP32 : OUT_INT8;
      i_job[ctx].cmd.fmt.bias_en = 1'b1;
      i_job[ctx].cmd.fmt.scale_en = 1'b1;
      m0 = $urandom_range(0, 100) * SUPER_M;
      n0 = $urandom_range(0, 100) * SUPER_N;
      i_job[ctx].cmd.m = 16'(m0 + SUPER_M);
      i_job[ctx].cmd.n = 16'(n0 + SUPER_N);
      for (int r = 0; r < SUPER_M / ARRAY_ROWS; r++) begin
        build_block(ctx, FP_ENABLE && st == 1, st, st == 1 && r == SUPER_M / ARRAY_ROWS - 1, 1'b1,
                    m0 + r * ARRAY_ROWS, ARRAY_ROWS, n0, SUPER_N, r == 0);
        foreach (block_tiles[t]) begin
          foreach (block_tiles[t][b]) built.push_back('{beat: block_tiles[t][b], due: 0, tile: tiles});
          tiles++;
        end
      end
    end

    // Release tile t when its pass ends, pass_cycles after the one before
    start = cycle + 10;
    for (int t = 0; t < tiles; t++) begin
      tile_deadline.push_back(start + longint'(t + 1) * pass_cycles);
      tile_last_take.push_back(-1);
    end
    foreach (built[i]) begin
      built[i].due = start + longint'(built[i].tile) * pass_cycles;
      paced_q.push_back(built[i]);
    end
    wait_blocks(blocks_sent, "paced tiles");
    paced_store = 1'b0;

    // Let the store free the last slot and the vector half go back
    while (free_due_q.size() > 0) @(posedge i_clk);
    repeat (20) @(posedge i_clk);

    late = 0;
    worst = -longint'(pass_cycles);
    foreach (tile_deadline[t]) begin
      longint over;
      over = tile_last_take[t] - tile_deadline[t];
      if (tile_last_take[t] < 0 || over > 0) late++;
      if (over > worst) worst = over;
    end
    $display("  %0d tiles of %0d beats every %0d cycles, %0d late, last beat at worst %0d cycles from the next pass end",
             tiles, ARRAY_ROWS * ARRAY_COLS / POST_LANES, pass_cycles, late, worst);
    report("tiles at pass rate each taken within a pass",
           late + data_bad + field_bad - bad_before);
  endtask

  // Values on the rounding ties and saturation points, every output format
  task automatic run_boundary();
    int bad_before;
    bad_before = data_bad + field_bad;
    boundary_mode = 1'b1;
    for (int i = 0; i < 24; i++) begin
      int ctx;
      wait_blocks(blocks_sent - 1, "boundary values");
      ctx = (expect_q.size() > 0 && expect_q[$].ctx == 1) ? 2 : 1;
      config_job(ctx, 1'b1);
      i_job[ctx].cmd.fmt.out_fmt = (i % 3 == 0) ? OUT_INT8 : ((i % 3 == 1) ? OUT_E4M3 : OUT_FP32);
      i_job[ctx].cmd.fmt.act = (i % 4 == 3) ? ACT_CLAMP : ACT_NONE;
      i_job[ctx].cmd.fmt.scale_en = 1'b0;
      i_job[ctx].cmd.fmt.bias_en = 1'b0;
      make_block(ctx, 1'b1, blocks_sent % 2, 1'b0, 1'b1, ARRAY_ROWS, SUPER_N);
    end
    wait_blocks(blocks_sent, "boundary values");
    boundary_mode = 1'b0;
    report("rounding ties and saturation points", data_bad + field_bad - bad_before);
  endtask

  // A poisoned scale line is reported for its context
  task automatic run_poison();
    int errs_before;
    int ctx;
    errs_before = err_count;
    ctx = 3;
    config_job(ctx, 1'b0);
    i_job[ctx].cmd.fmt.out_fmt = OUT_FP32;
    i_job[ctx].cmd.fmt.act = ACT_NONE;
    i_job[ctx].cmd.fmt.scale_en = 1'b1;
    poison_line[VEC_BASE+(blocks_sent%2)*2*VEC_LINES+VEC_LINES] = 1'b1;
    make_block(ctx, 1'b0, blocks_sent % 2, 1'b1, 1'b0, 2, ARRAY_COLS);
    wait_blocks(blocks_sent, "poison");
    poison_line.delete();
    report("poisoned scale line reported",
           (err_count > errs_before && err_last.ctx == ctx_t'(ctx) && err_last.code == ST_POISON) ? 0 : 1);
  endtask

  // Abort a context in the middle of a row block; its block never arrives
  task automatic run_abort();
    int ctx;
    int start;
    int bad;
    int data_before;
    bad = 0;
    data_before = data_bad + field_bad;
    ctx = 5;
    config_job(ctx, 1'b0);
    make_block(ctx, 1'b0, blocks_sent % 2, 1'b1, 1'b1, ARRAY_ROWS, SUPER_N);
    config_job(2, 1'b0);
    make_block(2, 1'b0, blocks_sent % 2, 1'b0, 1'b1, ARRAY_ROWS / 2, SUPER_N / 2);
    while (beat_q.size() > (ARRAY_ROWS / 2) * (SUPER_N / 2) / POST_LANES + 40) @(posedge i_clk);
    dropped_ctx = ctx;
    @(negedge i_clk);
    i_ctx_abort[ctx] = 1'b1;
    start = cycle;
    while (!o_ctx_idle[ctx] && cycle - start < 10000) @(posedge i_clk);
    if (!o_ctx_idle[ctx]) begin
      bad++;
      $display("ERROR aborted context never went idle");
    end
    repeat (3) @(posedge i_clk);
    @(negedge i_clk);
    i_ctx_abort[ctx] = 1'b0;
    wait_blocks(blocks_sent - 1, "abort");
    repeat (200) @(posedge i_clk);
    if (blocks_checked != blocks_sent - 1 || o_ctx_idle != '1) begin
      bad++;
      $display("ERROR abort: %0d of %0d blocks, idle %b", blocks_checked, blocks_sent - 1,
               o_ctx_idle);
    end
    dropped_ctx = -1;
    blocks_sent--;
    report("abort drops the context's row block", bad + data_bad + field_bad - data_before);
  endtask

  initial begin
    arith_valid = 1'b0;
    arith_a = '0;
    arith_b = '0;
    i_job = '0;
    i_ctx_abort = '0;
    if ($test$plusargs("seed")) begin
      int seed;
      void'($value$plusargs("seed=%d", seed));
      void'($urandom(seed));
    end
    repeat (5) @(posedge i_clk);
    i_rst_n = 1'b1;
    repeat (5) @(posedge i_clk);

    run_arith();
    run_random("random row blocks", 60, 1'b0);
    run_random("full row blocks", 8, 1'b1);
    sp_ready_pct = 30;
    rb_ready_pct = 20;
    run_random("row blocks under backpressure", 30, 1'b0);
    sp_ready_pct = 80;
    rb_ready_pct = 70;
    run_boundary();
    run_retry(40);
    sp_ready_pct = 30;
    rb_ready_pct = 20;
    run_retry(20);
    sp_ready_pct = 80;
    rb_ready_pct = 70;
    run_poison();
    run_abort();
    run_paced();
    report("no write outside an owned slot", stray_writes);
    report("vector halves released after their last row block",
           release_bad + release_q.size() + ((releases > 0) ? 0 : 1));
    report("all contexts idle at the end", (o_ctx_idle == '1) ? 0 : 1);
    $display("DONE tb_post");
    $finish;
  end

  initial begin
    #(64'(TIMEOUT) * 40);
    $display("FAIL tb_post timed out");
    $finish;
  end

endmodule
