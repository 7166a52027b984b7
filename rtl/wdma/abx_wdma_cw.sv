// Write engine completion port

module abx_wdma_cw
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_cw_valid,
    output logic       o_cw_ready,
    input  cw_req_t    i_cw,
    output logic       o_accept_valid,
    output qid_t       o_accept_qid,
    output logic       o_burst_valid,
    input  logic       i_burst_pop,
    output wr_cburst_t o_burst,
    output logic       o_beat_valid,
    input  logic       i_beat_pop,
    output wr_beat_t   o_beat
);

  localparam int unsigned WIDE_BYTES = CW_MAX_BEATS * LINE_BYTES;
  localparam int unsigned WIDE_W = WIDE_BYTES * 8;
  localparam int unsigned BEAT_COUNT_W = $clog2(CW_BEAT_DEPTH + 1);
  localparam int unsigned BURST_COUNT_W = $clog2(CW_BURST_DEPTH + 1);
  localparam int unsigned SPLIT_W = PAGE_LINE_W + 1;

  typedef enum logic [1:0] {
    CW_IDLE  = 2'd0,
    CW_SHIFT = 2'd1,
    CW_EMIT  = 2'd2
  } cw_state_e;

  cw_state_e                      state_r;
  logic                           open_r;
  cw_req_t                        req_r;
  logic       [       WIDE_W-1:0] wide_data_r;
  logic       [   WIDE_BYTES-1:0] wide_strb_r;
  logic       [   CW_BEATS_W-1:0] beats_r;
  logic       [   CW_BEATS_W-1:0] first_beats_r;
  logic       [   CW_BEATS_W-1:0] beat_r;
  logic       [        OFF_W-1:0] off;
  logic       [              7:0] end_byte;
  logic       [   CW_BEATS_W-1:0] beats;
  logic       [      SPLIT_W-1:0] page_left;
  logic       [   WIDE_BYTES-1:0] byte_mask;
  logic                           accept;
  logic                           beat_push;
  logic                           beat_ready;
  logic       [ BEAT_COUNT_W-1:0] beat_count;
  logic                           burst_push;
  logic                           burst_ready;
  logic       [BURST_COUNT_W-1:0] burst_count;
  wr_beat_t                       beat_in;
  wr_cburst_t                     burst_in;
  logic                           end_first;
  logic                           end_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= 1'b1;
    end
  end

  // Take a request only with room for all its beats and bursts
  assign o_cw_ready = open_r && state_r == CW_IDLE
                      && beat_count <= BEAT_COUNT_W'(CW_BEAT_DEPTH - CW_MAX_BEATS)
                      && burst_count <= BURST_COUNT_W'(CW_BURST_DEPTH - 2);
  assign accept = i_cw_valid && o_cw_ready;
  assign o_accept_valid = accept;
  assign o_accept_qid = i_cw.qid;

  // Place the bytes at their offset in the beats
  assign off = req_r.addr[OFF_W-1:0];
  assign end_byte = 8'(off) + 8'(req_r.nbytes) - 8'd1;
  assign beats = CW_BEATS_W'(end_byte >> LINE_SHIFT) + 1'b1;
  assign page_left = SPLIT_W'(PAGE_LINES) - SPLIT_W'(req_r.addr[PAGE_SHIFT-1:LINE_SHIFT]);

  always_comb begin
    for (int i = 0; i < WIDE_BYTES; i++) begin
      byte_mask[i] = i < 64 && 7'(i) < req_r.nbytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CW_IDLE;
    end else begin
      case (state_r)
        CW_IDLE: begin
          if (accept) begin
            state_r <= CW_SHIFT;
          end
        end
        CW_SHIFT: state_r <= CW_EMIT;
        CW_EMIT: begin
          if (beat_r == beats_r - 1'b1) begin
            state_r <= CW_IDLE;
          end
        end
        default:  state_r <= CW_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      req_r <= i_cw;
    end
    if (state_r == CW_SHIFT) begin
      wide_data_r <= WIDE_W'(req_r.data) << (8 * int'(off));
      wide_strb_r <= byte_mask << off;
      beats_r <= beats;
      first_beats_r <= SPLIT_W'(beats) > page_left ? CW_BEATS_W'(page_left) : beats;
      beat_r <= '0;
    end else if (state_r == CW_EMIT) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // One beat a cycle, a burst record once its last beat is queued
  assign beat_push = state_r == CW_EMIT;
  assign beat_in.data = wide_data_r[int'(beat_r)*LINE_W+:LINE_W];
  assign beat_in.strb = wide_strb_r[int'(beat_r)*LINE_BYTES+:LINE_BYTES];
  assign end_first = beat_r == first_beats_r - 1'b1;
  assign end_last = beat_r == beats_r - 1'b1;
  assign burst_push = beat_push && (end_first || end_last);

  always_comb begin
    burst_in.tag = req_r.tag;
    burst_in.qid = req_r.qid;
    burst_in.line_addr = req_r.addr[AXI_ADDR_W-1:LINE_SHIFT];
    burst_in.beats = first_beats_r;
    burst_in.last = end_last;
    if (!end_first) begin
      burst_in.line_addr = req_r.addr[AXI_ADDR_W-1:LINE_SHIFT] + ADDR_LINE_W'(first_beats_r);
      burst_in.beats = beats_r - first_beats_r;
    end
  end

  abx_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(CW_BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(beat_ready),
      .i_data (beat_in),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_pop),
      .o_data (o_beat),
      .o_count(beat_count)
  );

  abx_fifo #(
      .WIDTH($bits(wr_cburst_t)),
      .DEPTH(CW_BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_push),
      .o_ready(burst_ready),
      .i_data (burst_in),
      .o_valid(o_burst_valid),
      .i_ready(i_burst_pop),
      .o_data (o_burst),
      .o_count(burst_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> beat_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push |-> burst_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> i_cw.nbytes != '0 && i_cw.nbytes <= 7'd64);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cw_valid && !o_cw_ready |=> i_cw_valid && $stable(
      i_cw
  ));
`endif

endmodule
