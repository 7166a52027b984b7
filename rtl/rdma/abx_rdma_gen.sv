// Read engine burst generator

module abx_rdma_gen
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_rdma_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_req_valid,
    output logic                     o_req_ready,
    input  rd_req_t                  i_req,
    input  logic      [RD_SLOTS-1:0] i_slot_live,
    output logic                     o_burst_valid,
    input  logic                     i_burst_ready,
    output rd_burst_t                o_burst
);

  // Request in progress
  logic                         busy_r;
  logic       [     SLOT_W-1:0] slot_r;
  ctx_t                         ctx_r;
  qid_t                         qid_r;
  ld_kind_e                     kind_r;
  logic       [           35:0] stride_r;
  logic       [           15:0] row_bytes_r;
  logic       [            7:0] dst_pitch_r;
  logic       [           15:0] rows_left_r;
  logic       [      OFF_W-1:0] tail_r;
  logic       [           63:0] ahead_addr_r;
  line_addr_t                   ahead_dst_r;

  // Row segment in progress
  logic                         in_row_r;
  logic       [ADDR_LINE_W-1:0] cur_line_r;
  logic       [SEG_BEATS_W-1:0] beats_left_r;
  line_addr_t                   line_r;
  logic                         first_r;
  logic       [      OFF_W-1:0] off_r;
  logic                         extra_r;

  // Next request, held so that it starts as soon as the current one ends
  logic                         next_valid_r;
  rd_req_t                      next_r;
  logic                         load_next;

  // Output register
  logic                         burst_valid_r;
  rd_burst_t                    burst_r;

  logic                         can_emit;
  logic                         killed;
  logic                         take;
  logic                         emit;
  logic                         emit_drop;
  logic                         row_setup;
  logic       [      OFF_W-1:0] next_off;
  logic       [           16:0] next_end;
  logic       [SEG_BEATS_W-1:0] next_beats;
  logic                         next_extra;
  logic       [    BEATS_W-1:0] page_left;
  logic                         seg_last;
  logic       [    BEATS_W-1:0] burst_beats;
  logic       [    BEATS_W-1:0] burst_lines;
  logic                         req_last;
  rd_burst_t                    burst_nxt;

  assign can_emit = !burst_valid_r || i_burst_ready;
  assign killed = busy_r && !i_slot_live[slot_r];
  assign o_req_ready = !next_valid_r;
  assign take = i_req_valid && o_req_ready;

  // Shape the next row segment
  assign next_off = ahead_addr_r[OFF_W-1:0];
  assign next_end = 17'(next_off) + 17'(row_bytes_r) - 17'd1;
  assign next_beats = SEG_BEATS_W'(next_end >> LINE_SHIFT) + 1'b1;
  assign next_extra = (OFF_W + 1)'(next_off) + (OFF_W + 1)'(tail_r) >= (OFF_W + 1)'(LINE_BYTES);

  // Cut the segment at the page end
  assign page_left = BEATS_W'(PAGE_LINES) - BEATS_W'(cur_line_r[PAGE_LINE_W-1:0]);
  assign seg_last = beats_left_r <= SEG_BEATS_W'(page_left);
  assign burst_beats = seg_last ? BEATS_W'(beats_left_r) : page_left;
  assign burst_lines = burst_beats - BEATS_W'(first_r) + BEATS_W'(seg_last && !extra_r);
  assign req_last = seg_last && rows_left_r == '0;

  assign emit_drop = killed && can_emit;
  assign emit = busy_r && !killed && in_row_r && can_emit;
  assign row_setup = busy_r && !killed && (!in_row_r || (emit && seg_last && rows_left_r != '0));
  assign load_next = next_valid_r && (!busy_r || emit_drop || (emit && req_last));

  always_comb begin
    burst_nxt = '0;
    burst_nxt.slot = slot_r;
    burst_nxt.ctx = ctx_r;
    burst_nxt.qid = qid_r;
    burst_nxt.kind = kind_r;
    if (emit_drop) begin
      burst_nxt.drop = 1'b1;
      burst_nxt.req_last = 1'b1;
    end else begin
      burst_nxt.req_last = req_last;
      burst_nxt.line_addr = cur_line_r;
      burst_nxt.beats = burst_beats;
      burst_nxt.lines = burst_lines;
      burst_nxt.seg_first = first_r;
      burst_nxt.seg_last = seg_last;
      burst_nxt.extra = extra_r;
      burst_nxt.off = off_r;
      burst_nxt.tail = tail_r;
      burst_nxt.line0 = line_r;
    end
  end

  // Walk rows and bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      busy_r <= 1'b0;
      in_row_r <= 1'b0;
      burst_valid_r <= 1'b0;
    end else begin
      if (take) begin
        next_valid_r <= 1'b1;
      end else if (load_next) begin
        next_valid_r <= 1'b0;
      end

      if (load_next) begin
        busy_r   <= 1'b1;
        in_row_r <= 1'b0;
      end else if (emit_drop || (emit && req_last)) begin
        busy_r   <= 1'b0;
        in_row_r <= 1'b0;
      end else if (row_setup) begin
        in_row_r <= 1'b1;
      end else if (emit && seg_last) begin
        in_row_r <= 1'b0;
      end

      if (emit || emit_drop) begin
        burst_valid_r <= 1'b1;
      end else if (i_burst_ready) begin
        burst_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      next_r <= i_req;
    end

    if (load_next) begin
      slot_r <= next_r.slot;
      ctx_r <= next_r.ctx;
      qid_r <= next_r.qid;
      kind_r <= next_r.kind;
      stride_r <= next_r.stride;
      row_bytes_r <= next_r.row_bytes;
      dst_pitch_r <= next_r.dst_pitch;
      rows_left_r <= next_r.rows;
      tail_r <= OFF_W'(next_r.row_bytes - 16'd1);
      ahead_addr_r <= next_r.addr;
      ahead_dst_r <= next_r.dst;
    end else if (row_setup) begin
      cur_line_r <= ahead_addr_r[AXI_ADDR_W-1:LINE_SHIFT];
      beats_left_r <= next_beats;
      off_r <= next_off;
      extra_r <= next_extra;
      line_r <= ahead_dst_r - 1'b1;
      first_r <= 1'b1;
      ahead_addr_r <= ahead_addr_r + 64'(stride_r);
      ahead_dst_r <= ahead_dst_r + line_addr_t'(dst_pitch_r);
      rows_left_r <= rows_left_r - 1'b1;
    end else if (emit) begin
      cur_line_r <= {cur_line_r[ADDR_LINE_W-1:PAGE_LINE_W] + 1'b1, PAGE_LINE_W'(0)};
      beats_left_r <= beats_left_r - SEG_BEATS_W'(burst_beats);
      line_r <= line_r + line_addr_t'(burst_beats);
      first_r <= 1'b0;
    end

    if (emit || emit_drop) begin
      burst_r <= burst_nxt;
    end
  end

  assign o_burst_valid = burst_valid_r;
  assign o_burst = burst_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      o_burst
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit |-> burst_beats != '0 && burst_beats <= BEATS_W'(PAGE_LINES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_setup && in_row_r |-> rows_left_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !in_row_r |-> rows_left_r != '0);
`endif

endmodule
