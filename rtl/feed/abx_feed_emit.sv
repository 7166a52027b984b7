// Feeder emitter

module abx_feed_emit
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
  import abx_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass at the emit pointer
    input logic                    i_pass_valid,
    input logic   [PASS_IDX_W-1:0] i_pass_idx,
    input entry_t                  i_entry,
    input logic                    i_kill,
    input logic   [   CHUNK_W-1:0] i_chunk,
    input logic                    i_writers_past,
    input logic                    i_scales_past,
    input logic   [   NUM_CTX-1:0] i_ctx_abort,

    // Fill state of the transpose buffers
    input logic                  i_fill_a_complete,
    input logic [PASS_IDX_W-1:0] i_fill_a_owner,
    input logic                  i_fill_b_complete,
    input logic [PASS_IDX_W-1:0] i_fill_b_owner,
    input logic                  i_scale_a_complete,
    input logic [PASS_IDX_W-1:0] i_scale_a_owner,
    input logic                  i_scale_b_complete,
    input logic [PASS_IDX_W-1:0] i_scale_b_owner,

    // Buffer control
    output logic o_transfer,
    output logic o_transfer_scale,
    output logic o_skip,
    output logic o_pass_done,
    output logic o_shift,
    output logic o_scale_shift,

    // Slot at the head of each drain buffer
    input logic [ARRAY_ROWS-1:0][8:0] i_slot_a,
    input logic [ARRAY_COLS-1:0][8:0] i_slot_b,
    input logic [ARRAY_ROWS-1:0][7:0] i_scale_a,
    input logic [ARRAY_COLS-1:0][7:0] i_scale_b,

    // Slot stage towards the skew, and the MX side channel
    output op_ctrl_t                       o_ctrl,
    output logic     [ARRAY_ROWS-1:0][8:0] o_a,
    output logic     [ARRAY_COLS-1:0][8:0] o_b,
    output logic                           o_mx_valid,
    output mx_blk_t                        o_mx,

    // Dropped passes, busy and the context in the drain half
    output logic                  o_skip_valid,
    output logic [PASS_SEQ_W-1:0] o_skip_seq,
    output logic                  o_busy,
    output logic                  o_drain_active,
    output ctx_t                  o_drain_ctx
);

  // Emitter state, triplicated as well
  typedef struct packed {
    logic                  drain_active;
    logic                  in_pass;
    logic [SLOT_W:0]       chunk_slots;
    logic [SLOT_W-1:0]     slot;
    logic [KSTEP_W-1:0]    step;
    logic [KSTEP_W-1:0]    pass_slots;
    fmt_in_e               fmt;
    logic [PASS_SEQ_W-1:0] seq;
    ctx_t                  ctx;
    logic [SPAN_W-1:0]     span;
  } emit_t;

  function automatic emit_t emit_reset();
    emit_t value;
    value = '0;
    value.fmt = FMT_INT8;
    value.span = SPAN_W'(MIN_SPAN);
    return value;
  endfunction

  localparam emit_t EMIT_RESET = emit_reset();

  fmt_in_e                        emit_fmt;
  ctx_t                           emit_ctx;
  logic                           emit_mx;
  logic     [   CHUNK_W-1:0]      emit_chunk_final;
  logic     [   KSTEP_W-1:0]      emit_slots;
  logic     [    SLOT_W-1:0]      emit_slots_less;
  logic                           chunk_ready;
  logic                           transfer;
  logic                           transfer_scale;
  logic                           skip;
  emit_t                          em_nxt;
  emit_t                          em;
  logic                           fp;
  logic                           mx;
  logic                           slot_pass_last;
  logic                           slot_block_first;
  logic                           slot_block_last;
  logic                           slot_first;
  logic                           slot_last;
  logic                           span_met;
  logic                           emit;
  logic                           chunk_end;
  logic                           busy_r;

  // Slot stage
  op_ctrl_t                       ctrl_nxt;
  op_ctrl_t                       ctrl_r;
  logic     [ARRAY_ROWS-1:0][8:0] a_nxt;
  logic     [ARRAY_COLS-1:0][8:0] b_nxt;
  logic     [ARRAY_ROWS-1:0][8:0] a_r;
  logic     [ARRAY_COLS-1:0][8:0] b_r;
  logic     [ARRAY_ROWS-1:0]      nan_a_now;
  logic     [ARRAY_COLS-1:0]      nan_b_now;

  // The operand fields are for the generators and buffers
  logic                           unused;
  assign unused = ^{i_entry.trans_a, i_entry.trans_b, i_entry.a_base, i_entry.b_base,
                    i_entry.mx_a_base, i_entry.mx_b_base, i_entry.tile_m, i_entry.tile_n,
                    i_entry.rows, i_entry.cols};

  // Next chunk to emit
  assign emit_fmt = i_entry.fmt;
  assign emit_ctx = i_entry.ctx;
  assign emit_mx = FP_ENABLE && emit_fmt == FMT_MXFP4;
  assign emit_chunk_final = last_chunk(emit_fmt, i_entry.k_len);
  assign emit_slots = pass_slots(emit_fmt, i_entry.k_len);
  assign emit_slots_less = SLOT_W'(emit_slots - 1'b1);

  assign chunk_ready = i_fill_a_complete && i_fill_a_owner == i_pass_idx &&
      i_fill_b_complete && i_fill_b_owner == i_pass_idx &&
      (i_chunk != '0 || (i_scales_past && (!emit_mx ||
       (i_scale_a_complete && i_scale_a_owner == i_pass_idx &&
        i_scale_b_complete && i_scale_b_owner == i_pass_idx))));

  // Hand a chunk over as the previous one sends its last slot
  assign chunk_end = emit && ({1'b0, em.slot} + 1'b1) == em.chunk_slots;
  // A pass starts only if its context is not being aborted, and once
  // started it runs to its end so no cell keeps a partial sum
  assign transfer = i_pass_valid && !i_kill &&
      (i_chunk != '0 || !i_ctx_abort[emit_ctx]) && chunk_ready &&
      (!em.drain_active || chunk_end);
  assign transfer_scale = transfer && emit_mx && i_chunk == '0;

  // Drop a killed pass once every writer is past it
  assign skip = i_pass_valid && i_kill && i_writers_past;

  // Name a dropped pass to the accumulator, which then retires it without drains. The
  // report is voted because a lost one hangs an accumulator slot and a false one cuts a
  // pass short.
  logic [PASS_SEQ_W:0] skip_nxt;
  logic [PASS_SEQ_W:0] skip_r;

  assign skip_nxt = skip ? {1'b1, i_entry.seq} : '0;

  abx_vote #(
      .WIDTH(PASS_SEQ_W + 1)
  ) u_skip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (skip_nxt),
      .o_q    (skip_r)
  );

  assign o_skip_valid = skip_r[PASS_SEQ_W];
  assign o_skip_seq   = skip_r[PASS_SEQ_W-1:0];

  // Latch the pass at its first chunk and walk the slots of each chunk
  // in the drain half
  always_comb begin
    em_nxt = em;
    if (transfer && i_chunk == '0) begin
      em_nxt.fmt = emit_fmt;
      em_nxt.seq = i_entry.seq;
      em_nxt.ctx = emit_ctx;
      em_nxt.pass_slots = emit_slots;
    end
    if (transfer) begin
      em_nxt.drain_active = 1'b1;
      em_nxt.chunk_slots = (i_chunk == emit_chunk_final) ?
          {1'b0, emit_slots_less} + 1'b1 : (SLOT_W + 1)'(LINE_BYTES);
      em_nxt.slot = '0;
      if (i_chunk == '0) begin
        em_nxt.step = '0;
      end else if (emit) begin
        em_nxt.step = em.step + 1'b1;
      end
    end else if (emit) begin
      em_nxt.drain_active = !chunk_end;
      em_nxt.slot = em.slot + 1'b1;
      em_nxt.step = em.step + 1'b1;
    end
    if (emit) begin
      em_nxt.in_pass = !slot_pass_last;
    end
    if (emit && slot_last) begin
      em_nxt.span = SPAN_W'(1);
    end else if (em.span != SPAN_W'(MIN_SPAN)) begin
      em_nxt.span = em.span + 1'b1;
    end
  end

  abx_vote #(
      .WIDTH($bits(emit_t)),
      .RESET(EMIT_RESET)
  ) u_emit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (em_nxt),
      .o_q    (em)
  );

  // Slot position in the pass and its block
  assign fp = is_fp(em.fmt);
  assign mx = FP_ENABLE && em.fmt == FMT_MXFP4;
  assign slot_pass_last = em.step == em.pass_slots - 1'b1;
  assign slot_block_first = mx ? em.step[3:0] == '0 : em.step[4:0] == '0;
  assign slot_block_last = mx ? em.step[3:0] == '1 : em.step[4:0] == '1;
  assign slot_first = fp ? slot_block_first : em.step == '0;
  assign slot_last = fp ? slot_block_last : slot_pass_last;

  // Hold an end tag until the cell's previous drain is far enough back.
  // A short INT pass thus waits before its last slot, not after it.
  assign span_met = em.span == SPAN_W'(MIN_SPAN) || (mx && em.span >= SPAN_W'(MX_SPAN));
  assign emit = em.drain_active && (!slot_last || span_met);

  // Array busy from a pass's first slot to its last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= emit || em.in_pass;
    end
  end

  assign o_busy = busy_r;

  // Feed NaN elements as zero, keeping a parity error visible
  always_comb begin
    ctrl_nxt = '0;
    ctrl_nxt.valid = emit;
    ctrl_nxt.first = emit && slot_first;
    ctrl_nxt.last = emit && slot_last;
    ctrl_nxt.pass_last = emit && slot_pass_last;
    ctrl_nxt.fmt = em.fmt;
    ctrl_nxt.pass_seq = em.seq;
    ctrl_nxt.parity = ^{ctrl_nxt.valid, ctrl_nxt.first, ctrl_nxt.last, ctrl_nxt.pass_last,
                        ctrl_nxt.fmt, ctrl_nxt.pass_seq};
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      a_nxt[r] = emit ? i_slot_a[r] : '0;
      nan_a_now[r] = FP_ENABLE && emit && em.fmt == FMT_E4M3 && e4m3_nan(i_slot_a[r][6:0]);
      if (nan_a_now[r]) begin
        a_nxt[r] = {i_slot_a[r][8] ^ ^i_slot_a[r][7:0], 8'd0};
      end
    end
    for (int c = 0; c < ARRAY_COLS; c++) begin
      b_nxt[c] = emit ? i_slot_b[c] : '0;
      nan_b_now[c] = FP_ENABLE && emit && em.fmt == FMT_E4M3 && e4m3_nan(i_slot_b[c][6:0]);
      if (nan_b_now[c]) begin
        b_nxt[c] = {i_slot_b[c][8] ^ ^i_slot_b[c][7:0], 8'd0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      a_r    <= '0;
      b_r    <= '0;
    end else begin
      ctrl_r <= ctrl_nxt;
      a_r    <= a_nxt;
      b_r    <= b_nxt;
    end
  end

  assign o_ctrl = ctrl_r;
  assign o_a = a_r;
  assign o_b = b_r;

  // One MX record per FP block, sent with the block's last slot. Builds
  // without FP formats send none.
  if (FP_ENABLE) begin : g_mx
    logic    [ARRAY_ROWS-1:0] nan_a_r;
    logic    [ARRAY_COLS-1:0] nan_b_r;
    logic                     mx_valid_r;
    mx_blk_t                  mx_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        nan_a_r    <= '0;
        nan_b_r    <= '0;
        mx_valid_r <= 1'b0;
        mx_r       <= '0;
      end else begin
        mx_valid_r <= emit && fp && slot_block_last;
        if (emit && fp && slot_block_last) begin
          nan_a_r <= '0;
          nan_b_r <= '0;
          for (int r = 0; r < ARRAY_ROWS; r++) begin
            mx_r.scale_a[r] <= mx ? i_scale_a[r] : SCALE_ONE;
            mx_r.nan_a[r]   <= mx ? i_scale_a[r] == 8'hff : nan_a_r[r] || nan_a_now[r];
          end
          for (int c = 0; c < ARRAY_COLS; c++) begin
            mx_r.scale_b[c] <= mx ? i_scale_b[c] : SCALE_ONE;
            mx_r.nan_b[c]   <= mx ? i_scale_b[c] == 8'hff : nan_b_r[c] || nan_b_now[c];
          end
          mx_r.pass_seq  <= em.seq;
          mx_r.pass_last <= slot_pass_last;
        end else begin
          nan_a_r <= nan_a_r | nan_a_now;
          nan_b_r <= nan_b_r | nan_b_now;
        end
      end
    end

    assign o_mx_valid = mx_valid_r;
    assign o_mx = mx_r;
  end else begin : g_no_mx
    assign o_mx_valid = 1'b0;
    assign o_mx = '0;

    logic unused_mx;
    assign unused_mx = ^{i_scale_a, i_scale_b, nan_a_now, nan_b_now};
  end

  // Buffer control and the state the table needs
  assign o_transfer = transfer;
  assign o_transfer_scale = transfer_scale;
  assign o_skip = skip;
  assign o_pass_done = skip || (transfer && i_chunk == emit_chunk_final);
  assign o_shift = emit;
  assign o_scale_shift = emit && mx && slot_block_last;
  assign o_drain_active = em.drain_active;
  assign o_drain_ctx = em.ctx;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Drains of a cell at least MIN_SPAN cycles apart, MX_SPAN in MXFP4
  assert property (ctrl_nxt.last |-> em.span == SPAN_W'(MIN_SPAN) ||
                   (ctrl_nxt.fmt == FMT_MXFP4 && em.span >= SPAN_W'(MX_SPAN)));
  // Busy exactly while a pass is on the array
  assert property (emit |=> o_busy);
  assert property (ctrl_r.valid |-> o_busy);
  // A pass that started is never dropped
  assert property (transfer |-> !skip);
  // The last slot of a pass is the last slot of its chunk
  assert property (emit && slot_pass_last |-> chunk_end);
`endif

endmodule
