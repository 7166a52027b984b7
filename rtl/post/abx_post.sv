// Post-processing

module abx_post
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_fp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_in_valid,
    output logic                   o_in_ready,
    input  acc_out_t               i_in,
    input  job_t     [NUM_CTX-1:0] i_job,
    output logic                   o_sp_valid,
    input  logic                   i_sp_ready,
    output sp_req_t                o_sp_req,
    input  logic                   i_sp_rsp_valid,
    input  sp_rsp_t                i_sp_rsp,
    output logic                   o_rb_valid,
    input  logic                   i_rb_ready,
    output rb_t                    o_rb,
    input  logic                   i_slot_free_valid,
    input  logic                   i_slot_free,
    output logic                   o_vec_release_valid,
    output logic                   o_vec_release_half,
    input  logic     [NUM_CTX-1:0] i_ctx_abort,
    output logic     [NUM_CTX-1:0] o_ctx_idle,
    output logic                   o_err_valid,
    output job_err_t               o_err
);

  // Lane pipeline depth and output queue
  localparam int unsigned LANE_LAT = 14;
  localparam int unsigned OUT_DEPTH = LANE_LAT + 3;
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned BEAT_CNT_W = $clog2(IN_DEPTH + OUT_DEPTH + 2);
  localparam int unsigned WQ_DEPTH = 2;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // Vector lines: LINE_VALS FP32 values a line, one way per line of a tile row
  localparam int unsigned LINE_VALS = LINE_BYTES / 4;
  localparam int unsigned VEC_WAYS = (ARRAY_COLS > LINE_VALS) ? ARRAY_COLS / LINE_VALS : 1;
  localparam int unsigned WAY_W = (VEC_WAYS > 1) ? $clog2(VEC_WAYS) : 1;
  localparam int unsigned VLINE_W = (VEC_LINES > 1) ? $clog2(VEC_LINES) : 1;
  localparam int unsigned SCOL_W = $clog2(SUPER_N);
  localparam int unsigned SUPER_M_SHIFT = $clog2(SUPER_M);
  localparam int unsigned RB_TILES_W = $clog2(TILES_N + 1);
  localparam int unsigned LOFF_W = $clog2(LINE_VALS);
  localparam int unsigned LBYTE_W = $clog2(LINE_BYTES);
  localparam int unsigned STAGE_LINE_W = (STAGE_SLOT_LINES > 1) ? $clog2(STAGE_SLOT_LINES) : 1;
  localparam int unsigned KIND_BIAS = 0;
  localparam int unsigned KIND_SCALE = 1;
  localparam fp32_t FP32_ONE = 32'h3f80_0000;
  localparam fp32_t FP32_MINUS_ZERO = 32'h8000_0000;

  // Beat fields that travel beside the lanes
  typedef struct packed {
    ctx_t                  ctx;
    logic [15:0]           m;
    logic [15:0]           n0;
    logic [POST_W:0]       count;
    logic                  row_last;
    logic                  tile_last;
    logic                  job_last;
    logic                  vec_half;
    fmt_out_e              out_fmt;
    logic [ROW_W:0]        rb_rows;
    logic [SUPER_N_W-1:0]  rb_cols;
    logic [RB_TILES_W-1:0] rb_tiles;
    logic                  rb_release;
  } side_t;

  // Row block held in a staging slot
  typedef struct packed {
    ctx_t                  ctx;
    logic [15:0]           m0;
    logic [15:0]           n0;
    logic [ROW_W:0]        rows;
    logic [SUPER_N_W-1:0]  cols;
    logic [RB_TILES_W-1:0] tiles;
    logic [RB_TILES_W-1:0] landed;
    fmt_out_e              out_fmt;
    logic                  job_last;
    logic                  release_vec;
    logic                  vec_half;
  } slot_t;

  // Place of a finished beat in its staging line
  typedef struct packed {
    logic [STAGE_LINE_W-1:0] line;
    logic [LBYTE_W-1:0]      first;
    logic [LBYTE_W:0]        data_end;
    logic                    tail;
    logic                    full;
  } place_t;

  typedef struct packed {
    side_t                       side;
    place_t                      place;
    logic [POST_LANES-1:0][31:0] data;
  } done_beat_t;

  // Finished beat laid out in its staging line
  typedef struct packed {
    side_t                     side;
    logic [STAGE_LINE_W-1:0]   line;
    line_t                     data;
    logic [LINE_BYTES-1:0]     be;
    logic                      be_full;
  } placed_beat_t;

  typedef struct packed {
    ctx_t                   ctx;
    logic                   slot;
    line_addr_t             addr;
    logic [CW_PER_LINE-1:0] cw_en;
    line_t                  data;
  } write_t;

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_FILL   = 2'd1,
    SLOT_HANDED = 2'd2
  } slot_state_e;

  // Input queue
  logic                                                                  in_ready;
  logic        [$clog2(IN_DEPTH+1)-1:0]                                  in_count;
  logic                                                                  head_valid;
  acc_out_t                                                              head;
  logic                                                                  head_pop;
  logic        [                  31:0]                                  head_clamp_lo;
  logic        [                  31:0]                                  head_clamp_hi;
  fmt_word_t                                                             head_fmt;
  logic                                                                  head_aborted;
  logic        [            SCOL_W-1:0]                                  head_col;
  logic        [           VLINE_W-1:0]                                  head_vline;
  logic        [             WAY_W-1:0]                                  head_way;
  logic        [            LOFF_W-1:0]                                  head_offset;
  logic        [                   1:0]                                  need;
  logic        [                   1:0]                                  hit;
  logic                                                                  dispatch;
  logic        [          CREDIT_W-1:0]                                  credit_r;
  logic                                                                  credit_free;

  // Vector cache, one set of ways per kind
  logic        [                   1:0][  VEC_WAYS-1:0]                  vec_valid_r;
  logic        [                   1:0][  VEC_WAYS-1:0][CTX_W+VLINE_W:0] vec_tag_r;
  line_t       [                   1:0][  VEC_WAYS-1:0]                  vec_line_r;
  logic        [                   1:0]                                  fill_wait_r;
  ctx_t        [                   1:0]                                  fill_wait_ctx_r;
  ctx_t                                                                  fill_ctx_r;
  logic                                                                  fill_kind_r;
  logic        [       CTX_W+VLINE_W:0]                                  fill_tag_r;
  logic                                                                  fill_req_r;
  line_addr_t                                                            fill_addr_r;
  logic                                                                  fill_take;
  logic                                                                  fill_rsp;
  logic                                                                  rsp_kind;
  ctx_t                                                                  rsp_ctx;
  logic        [             WAY_W-1:0]                                  rsp_way;
  logic        [       CTX_W+VLINE_W:0]                                  rsp_tag;
  logic                                                                  invalidate;

  // Lanes and output queue
  logic        [        POST_LANES-1:0]                                  lane_valid;
  logic        [        POST_LANES-1:0][          31:0]                  lane_value;
  logic                                                                  side_valid;
  place_t                                                                side_place;
  side_t                                                                 side_in;
  side_t                                                                 side_out;
  logic                                                                  out_push;
  logic                                                                  out_ready;
  logic        [          CREDIT_W-1:0]                                  out_count;
  logic                                                                  queue_valid;
  done_beat_t                                                            queue_beat;
  logic                                                                  queue_pop;
  logic                                                                  out_valid;
  placed_beat_t                                                          out_beat;
  logic                                                                  out_pop;

  // Packer
  slot_state_e [                   1:0]                                  slot_state_r;
  slot_t       [                   1:0]                                  slot_r;
  logic        [                   1:0]                                  slot_younger_r;
  logic        [                   1:0][  WQ_CNT_W-1:0]                  slot_writes_r;
  logic                                                                  acc_valid_r;
  logic                                                                  acc_done_r;
  ctx_t                                                                  acc_ctx_r;
  logic                                                                  acc_slot_r;
  logic        [      STAGE_LINE_W-1:0]                                  acc_line_r;
  line_addr_t                                                            acc_addr_r;
  line_t                                                                 acc_data_r;
  logic        [        LINE_BYTES-1:0]                                  acc_be_r;
  logic                                                                  rb_presented_r;
  logic                                                                  rb_slot_r;
  logic                                                                  release_valid_r;
  logic                                                                  release_half_r;

  // Write queue
  logic                                                                  wq_push;
  logic                                                                  wq_ready;
  write_t                                                                wq_in;
  logic                                                                  wq_valid;
  write_t                                                                wq_head;
  logic                                                                  wq_pop;
  logic        [          WQ_CNT_W-1:0]                                  wq_count;
  logic                                                                  sp_presented_r;
  logic                                                                  sp_was_fill_r;
  logic                                                                  sp_use_fill;

  // Context bookkeeping
  logic        [           NUM_CTX-1:0][BEAT_CNT_W-1:0]                  beats_r;
  logic        [           NUM_CTX-1:0][  WQ_CNT_W-1:0]                  wq_ctx_r;

  // Queue incoming beats
  abx_fifo #(
      .WIDTH($bits(acc_out_t)),
      .DEPTH(IN_DEPTH)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_in_valid),
      .o_ready(in_ready),
      .i_data (i_in),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(in_count)
  );

  assign o_in_ready = in_ready;

  // Look up the head beat's scale and bias lines
  assign head_clamp_lo = i_job[head.ctx].cmd.clamp_lo;
  assign head_clamp_hi = i_job[head.ctx].cmd.clamp_hi;
  assign head_fmt = i_job[head.ctx].cmd.fmt;
  assign head_aborted = i_ctx_abort[head.ctx];
  assign head_col = head.n0[SCOL_W-1:0];
  assign head_vline = VLINE_W'(head_col >> LOFF_W);
  assign head_way = way_of(head_vline);
  assign head_offset = head_col[LOFF_W-1:0];
  assign need[KIND_BIAS] = head_fmt.out_fmt != OUT_INT32 && head_fmt.bias_en && head.count != '0;
  assign need[KIND_SCALE] = head_fmt.out_fmt != OUT_INT32 && head_fmt.scale_en && head.count != '0;

  // Size the head beat's row block from the job
  logic [         15:0] head_rb_m0;
  logic [         15:0] head_st_n0;
  logic [         15:0] head_m_left;
  logic [         15:0] head_n_left;
  logic [SUPER_N_W-1:0] head_rb_cols;
  logic                 head_st_last;

  assign head_rb_m0 = head.m & ~16'(ARRAY_ROWS - 1);
  assign head_st_n0 = head.n0 & ~16'(SUPER_N - 1);
  assign head_m_left = i_job[head.ctx].cmd.m - head_rb_m0;
  assign head_n_left = i_job[head.ctx].cmd.n - head_st_n0;
  assign head_rb_cols = (head_n_left >= 16'(SUPER_N)) ? SUPER_N_W'(SUPER_N) :
      head_n_left[SUPER_N_W-1:0];
  assign head_st_last = head_m_left <= 16'(ARRAY_ROWS) || head_rb_m0[SUPER_M_SHIFT-1:ROW_W] == '1;

  // Vector lines of one tile row map to distinct ways
  function automatic logic [WAY_W-1:0] way_of(logic [VLINE_W-1:0] line);
    return WAY_W'(line & VLINE_W'(VEC_WAYS - 1));
  endfunction

  function automatic logic [CTX_W+VLINE_W:0] vec_tag(ctx_t ctx, logic half,
                                                     logic [VLINE_W-1:0] line);
    return {ctx, half, line};
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      hit[k] = vec_valid_r[k][head_way] &&
          vec_tag_r[k][head_way] == vec_tag(head.ctx, head.vec_half, head_vline);
    end
  end

  assign credit_free = credit_r < CREDIT_W'(OUT_DEPTH);
  assign dispatch = head_valid && !head_aborted && ((need & ~hit) == '0) && credit_free;
  assign head_pop = head_valid && (head_aborted || dispatch);

  // Fetch a missing line, bias first. The two kinds are fetched side by side, one line of
  // each in flight, because a tile's first beat usually misses both and post would
  // otherwise wait two read latencies a tile.
  logic       [1:0] miss;
  logic             miss_kind;
  line_addr_t       miss_addr;

  assign miss = need & ~hit & ~fill_wait_r;
  assign miss_kind = miss[KIND_BIAS] ? 1'(KIND_BIAS) : 1'(KIND_SCALE);
  assign miss_addr = line_addr_t'(VEC_BASE + int'(head.vec_half) * 2 * VEC_LINES +
                                  int'(miss_kind) * VEC_LINES + int'(head_vline));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_req_r  <= 1'b0;
      fill_ctx_r  <= '0;
      fill_kind_r <= 1'b0;
      fill_tag_r  <= '0;
      fill_addr_r <= '0;
    end else begin
      if (!fill_req_r && head_valid && !head_aborted && miss != '0) begin
        fill_req_r  <= 1'b1;
        fill_ctx_r  <= head.ctx;
        fill_kind_r <= miss_kind;
        fill_tag_r  <= vec_tag(head.ctx, head.vec_half, head_vline);
        fill_addr_r <= miss_addr;
      end
      if (fill_take) begin
        fill_req_r <= 1'b0;
      end
    end
  end

  // Lines of each kind in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_wait_r     <= '0;
      fill_wait_ctx_r <= '0;
    end else begin
      if (fill_rsp) begin
        fill_wait_r[rsp_kind] <= 1'b0;
      end
      if (fill_take) begin
        fill_wait_r[fill_kind_r]     <= 1'b1;
        fill_wait_ctx_r[fill_kind_r] <= fill_ctx_r;
      end
    end
  end

  assign rsp_ctx = fill_wait_ctx_r[rsp_kind];

  abx_pipe #(
      .WIDTH (1 + WAY_W + CTX_W + VLINE_W + 1),
      .STAGES(SPAD_RD_LAT)
  ) u_rsp_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fill_take),
      .i_data ({fill_kind_r, way_of(fill_tag_r[VLINE_W-1:0]), fill_tag_r}),
      .o_valid(fill_rsp),
      .o_data ({rsp_kind, rsp_way, rsp_tag})
  );

  // Drop every line when a vector half is released, and the lines of an aborted context
  assign invalidate = release_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_valid_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int w = 0; w < VEC_WAYS; w++) begin
          if (invalidate || i_ctx_abort[vec_tag_r[k][w][CTX_W+VLINE_W-:CTX_W]]) begin
            vec_valid_r[k][w] <= 1'b0;
          end
        end
      end
      if (fill_rsp && !i_ctx_abort[rsp_ctx]) begin
        vec_valid_r[rsp_kind][rsp_way] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_rsp) begin
      vec_tag_r[rsp_kind][rsp_way]  <= rsp_tag;
      vec_line_r[rsp_kind][rsp_way] <= i_sp_rsp.rdata;
    end
  end

  // Feed the lanes; disabled steps get operands that leave the value unchanged

  for (genvar i = 0; i < POST_LANES; i++) begin : g_lane
    fp32_t scale;
    fp32_t bias;
    line_t scale_line;
    line_t bias_line;

    assign scale_line = vec_line_r[KIND_SCALE][head_way];
    assign bias_line = vec_line_r[KIND_BIAS][head_way];
    assign scale = need[KIND_SCALE] ? scale_line[32*(int'(head_offset)+i)+:32] : FP32_ONE;
    assign bias = need[KIND_BIAS] ? bias_line[32*(int'(head_offset)+i)+:32] : FP32_MINUS_ZERO;

    abx_post_lane u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (dispatch),
        .i_value   (head.data[i]),
        .i_is_fp   (head.is_fp),
        .i_scale   (scale),
        .i_bias    (bias),
        .i_act     (head_fmt.out_fmt == OUT_INT32 ? ACT_NONE : head_fmt.act),
        .i_clamp_lo(head_clamp_lo),
        .i_clamp_hi(head_clamp_hi),
        .i_out_fmt (head_fmt.out_fmt),
        .o_valid   (lane_valid[i]),
        .o_value   (lane_value[i])
    );
  end

  assign side_in = '{
          ctx: head.ctx,
          m: head.m,
          n0: head.n0,
          count: head.count,
          row_last: head.row_last,
          tile_last: head.tile_last,
          job_last: head.job_last,
          vec_half: head.vec_half,
          out_fmt: head_fmt.out_fmt,
          rb_rows:
          (
          head_m_left >= 16'(ARRAY_ROWS)
          ) ?
          (ROW_W + 1)'(ARRAY_ROWS)
          :
          head_m_left[ROW_W:0],
          rb_cols: head_rb_cols,
          rb_tiles: RB_TILES_W'((head_rb_cols + SUPER_N_W'(ARRAY_COLS - 1)) >> COL_W),
          rb_release: (head_fmt.bias_en || head_fmt.scale_en) && head_st_last
      };

  // Carry the beat fields beside the lanes
  logic  [LANE_LAT-1:0] side_valid_r;
  side_t [LANE_LAT-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[LANE_LAT-2:0], dispatch};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r <= {side_r[LANE_LAT-2:0], side_in};
  end

  assign side_valid = side_valid_r[LANE_LAT-1];
  assign side_out   = side_r[LANE_LAT-1];

  // Hold finished beats for the packer; credits keep room for every beat in the lanes
  assign out_push   = side_valid;

  abx_fifo #(
      .WIDTH($bits(done_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data ({side_out, side_place, lane_value}),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_beat),
      .o_count(out_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(dispatch) - CREDIT_W'(out_pop);
    end
  end

  // Work out the beat's place in its staging line as it leaves the lanes, densely in the
  // output format. The beat that ends the row also writes zeros to the rest of its line.
  // No other beat writes there, and the store reads whole lines, so a codeword left from
  // an earlier job would otherwise come back stale or poisoned.
  logic [SCOL_W-1:0] place_col;
  logic [       2:0] place_bytes;
  logic [SCOL_W+1:0] place_offset;

  assign place_col = side_out.n0[SCOL_W-1:0];
  assign place_bytes = out_bytes(side_out.out_fmt);
  assign place_offset = (SCOL_W + 2)'(place_col) * (SCOL_W + 2)'(place_bytes);

  always_comb begin
    side_place.line = STAGE_LINE_W'(int'(side_out.m[ROW_W-1:0]) * STAGE_ROW_LINES +
                                    (int'(place_offset) >> LBYTE_W));
    side_place.first = place_offset[LBYTE_W-1:0];
    side_place.data_end = (LBYTE_W + 1)'(side_place.first) +
        (LBYTE_W + 1)'(side_out.count) * (LBYTE_W + 1)'(place_bytes);
    side_place.tail = SUPER_N_W'(place_col) + SUPER_N_W'(side_out.count) == side_out.rb_cols;
    side_place.full = side_place.first == '0 &&
        (side_place.tail || side_place.data_end >= (LBYTE_W + 1)'(LINE_BYTES));
  end

  // Lay out the queue head's bytes
  side_t        queue_side;
  place_t       queue_place;
  placed_beat_t placed;

  assign queue_side  = queue_beat.side;
  assign queue_place = queue_beat.place;

  always_comb begin
    placed.side = queue_side;
    placed.line = queue_place.line;
    placed.be_full = queue_place.full;
    placed.data = '0;
    for (int i = 0; i < POST_LANES; i++) begin
      if (i < int'(queue_side.count)) begin
        if (out_bytes(queue_side.out_fmt) == 3'd1) begin
          placed.data[8*(int'(queue_place.first)+i)+:8] = queue_beat.data[i][7:0];
        end else begin
          placed.data[8*(int'(queue_place.first)+4*i)+:32] = queue_beat.data[i];
        end
      end
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      placed.be[b] = b >= int'(queue_place.first) &&
          (b < int'(queue_place.data_end) || queue_place.tail);
    end
  end

  // Register the laid-out beat ahead of the merge. The queue read and the byte placement
  // would otherwise sit in front of the line compare in one cycle, which misses the clock
  // on the server build. The credits count a beat until it leaves this register.
  assign queue_pop = queue_valid && (!out_valid || out_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid <= 1'b0;
    end else if (queue_pop) begin
      out_valid <= 1'b1;
    end else if (out_pop) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      out_beat <= placed;
    end
  end

  // Find the slot of the beat's row block, or open the free slot for it
  side_t                       beat;
  logic                        beat_aborted;
  logic                        beat_empty;
  logic       [          15:0] beat_rb_m0;
  logic       [          15:0] beat_st_n0;
  logic       [           1:0] beat_match;
  logic                        beat_hit;
  logic                        beat_slot;
  logic                        free_slot;
  line_addr_t                  beat_addr;
  logic                        beat_same;
  logic                        slot_open;
  logic                        flush_old;
  logic                        beat_take;
  logic                        keep_line;
  line_t                       merged_data;
  logic       [LINE_BYTES-1:0] merged_be;
  logic                        merged_full;

  assign beat = out_beat.side;
  assign beat_aborted = i_ctx_abort[beat.ctx];
  assign beat_empty = beat.count == '0;
  assign beat_rb_m0 = beat.m & ~16'(ARRAY_ROWS - 1);
  assign beat_st_n0 = beat.n0 & ~16'(SUPER_N - 1);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      beat_match[s] = slot_state_r[s] == SLOT_FILL && slot_r[s].ctx == beat.ctx &&
          slot_r[s].m0 == beat_rb_m0 && slot_r[s].n0 == beat_st_n0;
    end
  end

  assign beat_hit = beat_match != '0;
  assign free_slot = slot_state_r[0] != SLOT_FREE;
  assign beat_slot = beat_hit ? beat_match[1] : free_slot;
  assign beat_addr = line_addr_t'(STAGE_BASE + int'(beat_slot) * STAGE_SLOT_LINES + int'(out_beat.line));

  // Compare the line within the slot and the slot apart, which equals the address compare
  assign beat_same = out_beat.line == acc_line_r && beat_slot == acc_slot_r;

  // Merge beats of one staging line; flush a line when the next beat leaves it. An empty
  // beat only opens its row block.
  assign slot_open = beat_hit || slot_state_r[free_slot] == SLOT_FREE;
  assign flush_old = acc_valid_r && (acc_done_r || (out_valid && !beat_aborted && !beat_empty &&
                                                    slot_open && !beat_same) ||
                                     i_ctx_abort[acc_ctx_r]);
  assign beat_take = out_valid && !beat_aborted && slot_open &&
      (beat_empty || !acc_valid_r || (flush_old && wq_ready) ||
       (!acc_done_r && beat_same));
  assign out_pop = out_valid && (beat_aborted || beat_take);
  assign keep_line = acc_valid_r && !flush_old;
  assign merged_data = keep_line ? (acc_data_r & ~be_mask(out_beat.be)) | out_beat.data :
      out_beat.data;
  assign merged_be = keep_line ? acc_be_r | out_beat.be : out_beat.be;

  // Decide a full line on both inputs of the merge, so the compare only picks the result
  assign merged_full = keep_line ? (acc_be_r | out_beat.be) == '1 : out_beat.be_full;

  function automatic line_t be_mask(logic [LINE_BYTES-1:0] be);
    line_t mask;
    for (int b = 0; b < LINE_BYTES; b++) begin
      mask[8*b+:8] = {8{be[b]}};
    end
    return mask;
  endfunction

  function automatic logic [CW_PER_LINE-1:0] cw_of(logic [LINE_BYTES-1:0] be);
    logic [CW_PER_LINE-1:0] cw;
    for (int c = 0; c < CW_PER_LINE; c++) begin
      cw[c] = be[8*c+:8] != '0;
    end
    return cw;
  endfunction

  assign wq_push = flush_old && !i_ctx_abort[acc_ctx_r] && wq_ready;
  assign wq_in = '{
          ctx: acc_ctx_r,
          slot: acc_slot_r,
          addr: acc_addr_r,
          cw_en: cw_of(acc_be_r),
          data: acc_data_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
      acc_done_r <= 1'b0;
      acc_ctx_r <= '0;
      acc_slot_r <= 1'b0;
      acc_line_r <= '0;
      acc_addr_r <= '0;
      acc_be_r <= '0;
    end else begin
      if (flush_old && (wq_ready || i_ctx_abort[acc_ctx_r])) begin
        acc_valid_r <= 1'b0;
      end
      if (beat_take && !beat_empty) begin
        acc_valid_r <= 1'b1;
        acc_done_r <= beat.row_last || merged_full;
        acc_ctx_r <= beat.ctx;
        acc_slot_r <= beat_slot;
        acc_line_r <= out_beat.line;
        acc_addr_r <= beat_addr;
        acc_be_r <= merged_be;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take && !beat_empty) begin
      acc_data_r <= merged_data;
    end
  end

  // Staging writes go through a short queue
  abx_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_push),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  // Scratchpad port: a presented request holds, otherwise vector reads go first
  assign sp_use_fill = sp_presented_r ? sp_was_fill_r : fill_req_r;
  assign o_sp_valid = sp_use_fill ? fill_req_r : wq_valid;
  assign fill_take = o_sp_valid && i_sp_ready && sp_use_fill;
  assign wq_pop = o_sp_valid && i_sp_ready && !sp_use_fill;

  always_comb begin
    o_sp_req = '0;
    if (sp_use_fill) begin
      o_sp_req.addr = fill_addr_r;
    end else begin
      o_sp_req.we = 1'b1;
      o_sp_req.cw_en = wq_head.cw_en;
      o_sp_req.addr = wq_head.addr;
      o_sp_req.wdata = wq_head.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_presented_r <= 1'b0;
      sp_was_fill_r  <= 1'b0;
    end else begin
      sp_presented_r <= o_sp_valid && !i_sp_ready;
      sp_was_fill_r  <= sp_use_fill;
    end
  end

  // Hand row blocks to the store in the order they were opened, each once all its tiles
  // have landed and its staging writes have left the queue
  logic [1:0] slot_done;
  logic [1:0] slot_idle;
  logic [1:0] hand_ok;
  logic       hand_slot;
  logic       rb_hand;
  logic [1:0] slot_leave;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_done[s] = slot_state_r[s] == SLOT_FILL && slot_r[s].landed == slot_r[s].tiles;
      slot_idle[s] = !(acc_valid_r && acc_slot_r == 1'(s)) && slot_writes_r[s] == '0;
      hand_ok[s] = slot_done[s] && slot_idle[s] && !slot_younger_r[s] &&
          !i_ctx_abort[slot_r[s].ctx];
    end
  end

  assign hand_slot = rb_presented_r ? rb_slot_r : !hand_ok[0];
  assign o_rb_valid = rb_presented_r || hand_ok != '0;
  assign rb_hand = o_rb_valid && i_rb_ready;

  always_comb begin
    o_rb = '0;
    o_rb.ctx = slot_r[hand_slot].ctx;
    o_rb.slot = hand_slot;
    o_rb.m0 = slot_r[hand_slot].m0;
    o_rb.rows = slot_r[hand_slot].rows;
    o_rb.n0 = slot_r[hand_slot].n0;
    o_rb.cols = slot_r[hand_slot].cols;
    o_rb.out_fmt = slot_r[hand_slot].out_fmt;
    o_rb.job_last = slot_r[hand_slot].job_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_presented_r <= 1'b0;
      rb_slot_r <= 1'b0;
    end else begin
      rb_presented_r <= o_rb_valid && !i_rb_ready;
      rb_slot_r <= hand_slot;
    end
  end

  // Slots leave the fill state when handed, or when their context is aborted
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_leave[s] = slot_state_r[s] == SLOT_FILL && ((rb_hand && hand_slot == 1'(s)) ||
          (i_ctx_abort[slot_r[s].ctx] && !(rb_presented_r && rb_slot_r == 1'(s))));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r   <= '{default: SLOT_FREE};
      slot_younger_r <= '0;
      slot_writes_r  <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        slot_writes_r[s] <= slot_writes_r[s] + WQ_CNT_W'(wq_push && acc_slot_r == 1'(s)) -
            WQ_CNT_W'(wq_pop && wq_head.slot == 1'(s));
        if (slot_leave[s]) begin
          slot_state_r[s] <= (rb_hand && hand_slot == 1'(s)) ? SLOT_HANDED : SLOT_FREE;
          slot_younger_r[~1'(s)] <= 1'b0;
        end
        if (i_slot_free_valid && i_slot_free == 1'(s)) begin
          slot_state_r[s] <= SLOT_FREE;
        end
      end
      if (beat_take && !beat_hit) begin
        slot_state_r[beat_slot] <= SLOT_FILL;
        slot_younger_r[beat_slot] <= slot_state_r[!beat_slot] == SLOT_FILL &&
            !slot_leave[!beat_slot];
      end
    end
  end

  // Open a row block on its first beat and count its tiles as they land
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (beat_take) begin
      if (!beat_hit) begin
        slot_r[beat_slot].ctx <= beat.ctx;
        slot_r[beat_slot].m0 <= beat_rb_m0;
        slot_r[beat_slot].n0 <= beat_st_n0;
        slot_r[beat_slot].rows <= beat.rb_rows;
        slot_r[beat_slot].cols <= beat.rb_cols;
        slot_r[beat_slot].tiles <= beat.rb_tiles;
        slot_r[beat_slot].landed <= RB_TILES_W'(beat.tile_last);
        slot_r[beat_slot].out_fmt <= beat.out_fmt;
        slot_r[beat_slot].job_last <= beat.job_last;
        slot_r[beat_slot].release_vec <= beat.rb_release;
        slot_r[beat_slot].vec_half <= beat.vec_half;
      end else begin
        slot_r[beat_slot].landed <= slot_r[beat_slot].landed + RB_TILES_W'(beat.tile_last);
        if (beat.job_last) begin
          slot_r[beat_slot].job_last <= 1'b1;
        end
      end
    end
  end

  // Release the vector half once the last row block of its super-tile is handed, because
  // every beat that reads its lines has then left the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      release_half_r  <= 1'b0;
    end else begin
      release_valid_r <= rb_hand && slot_r[hand_slot].release_vec;
      release_half_r  <= slot_r[hand_slot].vec_half;
    end
  end

  assign o_vec_release_valid = release_valid_r;
  assign o_vec_release_half  = release_half_r;

  // Report a poisoned vector line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_err <= '0;
    end else begin
      o_err_valid <= fill_rsp && i_sp_rsp.poison && !i_ctx_abort[rsp_ctx];
      o_err.ctx <= rsp_ctx;
      o_err.code <= ST_POISON;
      o_err.detail <= '0;
      o_err.addr <= '0;
    end
  end

  // Count each context's beats, queued writes and pending work
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r  <= '0;
      wq_ctx_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        beats_r[c] <= beats_r[c] + BEAT_CNT_W'(i_in_valid && in_ready && i_in.ctx == CTX_W'(c)) -
            BEAT_CNT_W'(head_pop && head_aborted && head.ctx == CTX_W'(c)) -
            BEAT_CNT_W'(out_pop && beat.ctx == CTX_W'(c));
        wq_ctx_r[c] <= wq_ctx_r[c] + WQ_CNT_W'(wq_push && acc_ctx_r == CTX_W'(c)) -
            WQ_CNT_W'(wq_pop && wq_head.ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_idle[c] = beats_r[c] == '0 && wq_ctx_r[c] == '0 &&
          !(acc_valid_r && acc_ctx_r == CTX_W'(c)) &&
          !(fill_req_r && fill_ctx_r == CTX_W'(c)) &&
          !(fill_wait_r[0] && fill_wait_ctx_r[0] == CTX_W'(c)) &&
          !(fill_wait_r[1] && fill_wait_ctx_r[1] == CTX_W'(c)) &&
          !(rb_presented_r && slot_r[rb_slot_r].ctx == CTX_W'(c));
      for (int s = 0; s < 2; s++) begin
        if (slot_state_r[s] == SLOT_FILL && slot_r[s].ctx == CTX_W'(c)) begin
          o_ctx_idle[c] = 1'b0;
        end
      end
    end
  end

  // Only the output fields of the format word and the data of a response are used
  logic unused;
  assign unused = ^{i_sp_rsp_valid, i_sp_rsp.corrected, out_ready, out_count, in_count, lane_valid, wq_count,
                    head_fmt.reserved, head_fmt.ordered, head_fmt.trans_a, head_fmt.trans_b,
                    head_fmt.in_fmt};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  assert property (o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(o_rb));

  // Read data arrives exactly SPAD_RD_LAT cycles after the request
  assert property (i_sp_rsp_valid == fill_rsp);

  // One line of each kind in flight, and every response has its request
  assert property (fill_take |-> !fill_wait_r[fill_kind_r]);
  assert property (fill_rsp |-> fill_wait_r[rsp_kind]);

  // Credits keep the output queue from overflowing
  assert property (out_push |-> out_ready);
  assert property (lane_valid[0] == side_valid);

  // A slot is handed back only after it was handed over
  assert property (i_slot_free_valid |-> slot_state_r[i_slot_free] == SLOT_HANDED);

  // A row block never gets more tiles than it holds, and is handed whole
  for (genvar s = 0; s < 2; s++) begin : g_slot_check
    assert property (slot_state_r[s] == SLOT_FILL |-> slot_r[s].landed <= slot_r[s].tiles);
    assert property (rb_hand && hand_slot == 1'(s) |-> slot_done[s]);
  end

  // Two open row blocks are ordered, one older and one younger
  assert property (slot_younger_r != 2'b11);
  assert property (slot_younger_r[0] |-> slot_state_r[0] == SLOT_FILL);
  assert property (slot_younger_r[1] |-> slot_state_r[1] == SLOT_FILL);
`endif

endmodule
