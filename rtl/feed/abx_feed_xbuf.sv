// Feeder transpose buffer

module abx_feed_xbuf
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Response at the head of the port FIFO and its pass
    input  logic       i_rsp_valid,
    input  rsp_t       i_rsp,
    input  fill_view_t i_view,
    output logic       o_rsp_pop,
    output logic       o_pass_end,
    output logic       o_poison,

    // Scale line at the head of the scale port FIFO and its pass
    input  logic       i_scale_rsp_valid,
    input  rsp_t       i_scale_rsp,
    input  fill_view_t i_scale_view,
    output logic       o_scale_rsp_pop,
    output logic       o_scale_pass_end,
    output logic       o_scale_poison,

    // Fill state towards the emitter
    output logic                  o_fill_complete,
    output logic [PASS_IDX_W-1:0] o_fill_owner,
    output logic                  o_scale_complete,
    output logic [PASS_IDX_W-1:0] o_scale_owner,

    // Emitter control
    input logic                  i_transfer,
    input logic                  i_transfer_scale,
    input logic                  i_discard,
    input logic [PASS_IDX_W-1:0] i_discard_idx,
    input logic                  i_shift,
    input logic                  i_scale_shift,

    // Slot at the head of the drain buffer, parity in bit 8
    output logic [LANES-1:0][8:0] o_slot,
    output logic [LANES-1:0][7:0] o_scale
);

  localparam int unsigned SLOTS = LINE_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned HALF_W = LINE_W / 2;

  // Owner of a half, triplicated against upsets
  typedef struct packed {
    logic                  busy;
    logic                  complete;
    logic [PASS_IDX_W-1:0] owner;
  } fill_t;

  op_t                            op;
  logic                           pair;
  logic                           live;
  logic                           elem_writable;
  logic                           elem_write;

  // Fill half and drain half
  logic  [              8:0]      fill_r             [SLOTS][LANES];
  logic  [              8:0]      drain_r            [SLOTS][LANES];
  fill_t                          fill_nxt;
  fill_t                          fill;
  logic                           fill_clear;

  // Line as written into a lane row (buffered) or a slot row (direct)
  logic  [CHUNK_ELEMS_W-1:0]      elems;
  logic  [        SLOTS-1:0][7:0] row_data;
  logic  [        SLOTS-1:0]      row_parity;
  line_t                          shifted;
  logic  [   LINE_BYTES-1:0]      shifted_parity;
  logic  [        LANES-1:0][7:0] lane_byte;
  logic  [        LANES-1:0]      lane_byte_parity;
  logic  [        HALF_W-1:0]     pair_low;
  logic  [        HALF_W-1:0]     pair_high;
  logic  [    HALF_BYTES-1:0]     pair_low_parity;
  logic  [    HALF_BYTES-1:0]     pair_high_parity;
  logic                           pair_high_ok;
  logic  [        LANES-1:0][7:0] lane_pair;
  logic  [        LANES-1:0]      lane_pair_parity;
  logic  [        LANES-1:0]      row_we;
  logic  [        SLOTS-1:0]      slot_we;

  assign op = i_rsp.op;
  assign pair = is_pair(i_view.fmt);
  assign live = i_rsp_valid && !i_view.kill && op.kind != OP_END;

  // Write when the fill half is free or already holds this chunk
  assign elem_writable = !fill.busy || (fill.owner == op.tidx && !fill.complete) ||
      (fill.complete && i_transfer);
  assign elem_write = live && elem_writable;

  // Drop lines of killed passes, write the others when there is room
  assign o_rsp_pop = i_rsp_valid && (!live || elem_write);
  assign o_pass_end = o_rsp_pop && op.pass_end;
  assign o_poison = o_rsp_pop && live && i_rsp.poison;

  // The port corrected the tag, so its check bits end here
  logic unused_check;
  assign unused_check = ^{i_rsp.op_check, op.side, i_view.scale_offset};

  // Mask elements at and beyond K to the nibble
  assign elems = chunk_elems(i_view.fmt, i_view.k_len, op.chunk);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [7:0] data;
      logic lo_ok;
      logic hi_ok;
      data = i_rsp.data[8*s+:8];
      lo_ok = pair ? (CHUNK_ELEMS_W'(2 * s) < elems) : (CHUNK_ELEMS_W'(s) < elems);
      hi_ok = pair ? (CHUNK_ELEMS_W'(2 * s + 1) < elems) : lo_ok;
      row_data[s] = {hi_ok ? data[7:4] : 4'd0, lo_ok ? data[3:0] : 4'd0};
      // Keep a parity error of the dropped nibble visible
      row_parity[s] = hi_ok ? i_rsp.parity[s] : (lo_ok ? i_rsp.parity[s] ^ ^data[7:4] : 1'b0);
    end
  end

  // Select the tile's lanes out of a direct line
  assign shifted = i_rsp.data >> (8 * i_view.elem_offset);
  assign shifted_parity = i_rsp.parity >> i_view.elem_offset;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic lane_ok;
      lane_ok = LANE_COUNT_W'(l) < i_view.count;
      lane_byte[l] = lane_ok ? shifted[8*l+:8] : 8'd0;
      lane_byte_parity[l] = lane_ok && shifted_parity[l];
    end
  end

  // A four-bit direct line holds K pair p, row 2p in the low half and row
  // 2p + 1 in the high half, with the tile at the same offset in each
  assign pair_low = i_rsp.data[0+:HALF_W] >> (8 * i_view.elem_offset);
  assign pair_high = i_rsp.data[HALF_W+:HALF_W] >> (8 * i_view.elem_offset);
  assign pair_low_parity = i_rsp.parity[0+:HALF_BYTES] >> i_view.elem_offset;
  assign pair_high_parity = i_rsp.parity[HALF_BYTES+:HALF_BYTES] >> i_view.elem_offset;
  assign pair_high_ok = CHUNK_ELEMS_W'(2 * op.dest + 1) < elems;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [7:0] low_byte;
      logic [7:0] high_byte;
      logic [3:0] low_nibble;
      logic [3:0] high_nibble;
      logic       low_parity;
      logic       high_parity;
      logic       lane_ok;
      lane_ok = LANE_COUNT_W'(l) < i_view.count;
      low_byte = pair_low[8*(l/2)+:8];
      high_byte = pair_high[8*(l/2)+:8];
      // Take each nibble's parity from its byte, so a parity error stays visible
      if (l % 2 == 0) begin
        low_nibble  = low_byte[3:0];
        high_nibble = high_byte[3:0];
        low_parity  = pair_low_parity[l/2] ^ ^low_byte[7:4];
        high_parity = pair_high_parity[l/2] ^ ^high_byte[7:4];
      end else begin
        low_nibble  = low_byte[7:4];
        high_nibble = high_byte[7:4];
        low_parity  = pair_low_parity[l/2] ^ ^low_byte[3:0];
        high_parity = pair_high_parity[l/2] ^ ^high_byte[3:0];
      end
      if (!pair_high_ok) begin
        high_nibble = 4'd0;
        high_parity = 1'b0;
      end
      lane_pair[l] = lane_ok ? {high_nibble, low_nibble} : 8'd0;
      lane_pair_parity[l] = lane_ok && (low_parity ^ high_parity);
    end
  end

  // Decode the destination
  always_comb begin
    row_we  = '0;
    slot_we = '0;
    if (elem_write && i_view.buffered) begin
      row_we[LANE_W'(op.dest)] = 1'b1;
    end
    if (elem_write && !i_view.buffered) begin
      slot_we[SLOT_W'(op.dest)] = 1'b1;
    end
  end

  assign fill_clear = i_transfer || (i_discard && fill.busy && fill.owner == i_discard_idx);

  // Write the fill half, clearing it as it is handed over
  logic [8:0] fill_kept[SLOTS][LANES];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < LANES; l++) begin
        fill_kept[s][l] = fill_clear ? 9'd0 : fill_r[s][l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < LANES; l++) begin
        if (!i_rst_n) begin
          fill_r[s][l] <= '0;
        end else if (row_we[l]) begin
          fill_r[s][l] <= {row_parity[s], row_data[s]};
        end else if (slot_we[s] && !pair) begin
          fill_r[s][l] <= {lane_byte_parity[l], lane_byte[l]};
        end else if (slot_we[s]) begin
          fill_r[s][l] <= {lane_pair_parity[l], lane_pair[l]};
        end else begin
          fill_r[s][l] <= fill_kept[s][l];
        end
      end
    end
  end

  // Track the owner of the fill half
  always_comb begin
    fill_nxt = fill;
    if (elem_write) begin
      fill_nxt.busy     = 1'b1;
      fill_nxt.complete = op.last;
      fill_nxt.owner    = op.tidx;
    end else if (fill_clear) begin
      fill_nxt.busy     = 1'b0;
      fill_nxt.complete = 1'b0;
    end
  end

  abx_vote #(
      .WIDTH($bits(fill_t))
  ) u_fill (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fill_nxt),
      .o_q    (fill)
  );

  assign o_fill_complete = fill.complete;
  assign o_fill_owner = fill.owner;

  // Load and shift the drain half
  always_ff @(posedge i_clk) begin
    if (i_transfer) begin
      drain_r <= fill_r;
    end else if (i_shift) begin
      for (int s = 0; s < SLOTS - 1; s++) begin
        drain_r[s] <= drain_r[s+1];
      end
      drain_r[SLOTS-1] <= '{default: '0};
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_slot
    assign o_slot[l] = drain_r[0][l];
  end

  // MX scales of the pass
  if (FP_ENABLE) begin : g_scale
    logic [7:0] scale_fill_r[LANES][BLOCKS];
    logic [7:0] scale_active_r[LANES][BLOCKS];
    fill_t scale_nxt;
    fill_t scale;
    op_t scale_op;
    logic scale_live;
    logic scale_writable;
    logic scale_write;
    logic scale_clear;
    line_t scale_line;

    assign scale_op = i_scale_rsp.op;
    assign scale_live = i_scale_rsp_valid && !i_scale_view.kill && scale_op.kind != OP_END;
    assign scale_writable = !scale.busy || (scale.owner == scale_op.tidx && !scale.complete) ||
        (scale.complete && i_transfer_scale);
    assign scale_write = scale_live && scale_writable;
    assign scale_clear = i_transfer_scale ||
        (i_discard && scale.busy && scale.owner == i_discard_idx);
    assign scale_line = i_scale_rsp.data >> (8 * i_scale_view.scale_offset);

    // Drop scale lines of killed passes as well
    assign o_scale_rsp_pop = i_scale_rsp_valid && (!scale_live || scale_write);
    assign o_scale_pass_end = o_scale_rsp_pop && scale_op.pass_end;
    assign o_scale_poison = o_scale_rsp_pop && scale_live && i_scale_rsp.poison;

    // Lane lines hold a row of blocks, block lines hold a block of lanes
    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < BLOCKS; b++) begin
          if (!i_rst_n) begin
            scale_fill_r[l][b] <= SCALE_ONE;
          end else if (scale_write && i_scale_view.buffered && scale_op.dest == DEST_W'(l)) begin
            scale_fill_r[l][b] <= i_scale_rsp.data[8*b+:8];
          end else if (scale_write && !i_scale_view.buffered && scale_op.dest == DEST_W'(b)) begin
            scale_fill_r[l][b] <= (LANE_COUNT_W'(l) < i_scale_view.count) ?
                scale_line[8*l+:8] : SCALE_ONE;
          end else if (scale_clear) begin
            scale_fill_r[l][b] <= SCALE_ONE;
          end
        end
      end
    end

    always_comb begin
      scale_nxt = scale;
      if (scale_write) begin
        scale_nxt.busy     = 1'b1;
        scale_nxt.complete = scale_op.last;
        scale_nxt.owner    = scale_op.tidx;
      end else if (scale_clear) begin
        scale_nxt.busy     = 1'b0;
        scale_nxt.complete = 1'b0;
      end
    end

    abx_vote #(
        .WIDTH($bits(fill_t))
    ) u_scale (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (scale_nxt),
        .o_q    (scale)
    );

    // Step to the next block's scales
    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LANES; l++) begin
        if (i_transfer_scale) begin
          scale_active_r[l] <= scale_fill_r[l];
        end else if (i_scale_shift) begin
          for (int b = 0; b < BLOCKS - 1; b++) begin
            scale_active_r[l][b] <= scale_active_r[l][b+1];
          end
          scale_active_r[l][BLOCKS-1] <= SCALE_ONE;
        end
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign o_scale[l] = scale_active_r[l][0];
    end

    assign o_scale_complete = scale.complete;
    assign o_scale_owner = scale.owner;

    // The tag was corrected in the port, and fields of a scale view
    // that only elements use
    logic unused;
    assign unused = ^{i_scale_rsp.op_check, i_scale_rsp.parity, scale_op.chunk, scale_op.side,
                      i_scale_view.fmt, i_scale_view.k_len, i_scale_view.elem_offset};

`ifndef SYNTHESIS
    // Scale lines carry scales or end markers only
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_scale_rsp_valid |-> i_scale_rsp.op.kind != OP_ELEM);
`endif
  end else begin : g_no_scale
    assign o_scale = '0;
    assign o_scale_complete = 1'b0;
    assign o_scale_owner = '0;
    assign o_scale_rsp_pop = i_scale_rsp_valid;
    assign o_scale_pass_end = 1'b0;
    assign o_scale_poison = 1'b0;

    // Scale controls have no function without FP formats
    logic unused;
    assign unused = ^{i_transfer_scale, i_scale_shift, i_scale_rsp, i_scale_view};
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The emitter hands over only complete chunks
  assert property (i_transfer |-> fill.complete);
  // Element lines carry elements or end markers only
  assert property (i_rsp_valid |-> op.kind != OP_SCALE);
  // Destinations stay inside the buffer
  assert property (elem_write && i_view.buffered |-> int'(op.dest) < LANES);
  assert property (elem_write && !i_view.buffered |-> int'(op.dest) < SLOTS);
`endif

endmodule
