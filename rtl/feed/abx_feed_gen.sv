// Feeder line request generator

module abx_feed_gen
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
#(
    // Lines between stored rows in the buffered and direct orientations
    parameter int unsigned PITCH_BUFFERED = 1,
    parameter int unsigned PITCH_DIRECT   = 1,
    // Lines between scale rows of a K-major scale matrix
    parameter int unsigned PITCH_SCALE_K  = 1,
    // Walk the E8M0 scale lines of MXFP4 passes instead of the elements
    parameter bit          SCALES         = 1'b0,
    parameter logic        SIDE           = SIDE_A
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass at the generator pointer
    input  logic                       i_pass_valid,
    input  logic      [PASS_IDX_W-1:0] i_pass_idx,
    input  gen_view_t                  i_view,
    output logic                       o_pass_done,

    // Line requests
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output op_t        o_op,
    output line_addr_t o_addr
);

  localparam int unsigned INDEX_W = CHUNK_ELEMS_W;
  localparam int unsigned ADDR_CALC_W = SPAD_LINE_W;

  // Walk through a pass, triplicated against upsets
  typedef struct packed {
    logic [CHUNK_W-1:0] chunk;
    logic [INDEX_W-1:0] index;
  } walk_t;

  walk_t                   walk_nxt;
  walk_t                   walk;

  logic                    mx;
  logic                    pair;
  logic                    scale_phase;
  logic                    marker;
  logic  [    INDEX_W-1:0] count;
  logic  [    INDEX_W-1:0] elems;
  logic  [    CHUNK_W-1:0] chunk_final;
  logic  [      BLOCK_W:0] blocks;
  logic                    op_last;
  logic  [ADDR_CALC_W-1:0] row;
  logic  [ADDR_CALC_W-1:0] line;
  logic  [   OFFSET_W-1:0] tile_bytes;
  logic                    take;

  assign mx = FP_ENABLE && i_view.fmt == FMT_MXFP4;
  assign pair = is_pair(i_view.fmt);
  assign scale_phase = SCALES;
  // A scale walker sends only an end marker for a pass without scales
  assign marker = i_view.kill || (SCALES && !mx);
  assign chunk_final = last_chunk(i_view.fmt, i_view.k_len);
  assign blocks = (BLOCK_W + 1)'((i_view.k_len + KSTEP_W'(BLOCK_ELEMS - 1)) >> $clog2(BLOCK_ELEMS));
  assign tile_bytes = pair ? i_view.tile >> 1 : i_view.tile;

  // Lines in this step of the pass
  assign elems = chunk_elems(i_view.fmt, i_view.k_len, walk.chunk);

  always_comb begin
    if (scale_phase) begin
      count = i_view.buffered ? INDEX_W'(i_view.count) : INDEX_W'(blocks);
    end else if (i_view.buffered) begin
      count = INDEX_W'(i_view.count);
    end else begin
      // A direct four-bit line holds a K pair
      count = pair ? (elems + 1'b1) >> 1 : elems;
    end
  end

  assign op_last = walk.index == count - 1'b1;

  // Line address from the panel layout
  always_comb begin
    row  = '0;
    line = '0;
    if (scale_phase) begin
      if (i_view.buffered) begin
        line = ADDR_CALC_W'(i_view.mx_base) + ADDR_CALC_W'(i_view.tile) + ADDR_CALC_W'(walk.index);
      end else begin
        line = ADDR_CALC_W'(i_view.mx_base) + ADDR_CALC_W'(walk.index) * ADDR_CALC_W'(PITCH_SCALE_K) +
            ADDR_CALC_W'(i_view.tile >> SLOT_W);
      end
    end else if (i_view.buffered) begin
      row = ADDR_CALC_W'(i_view.tile) + ADDR_CALC_W'(walk.index);
      line = ADDR_CALC_W'(i_view.base) + row * ADDR_CALC_W'(PITCH_BUFFERED) + ADDR_CALC_W'(walk.chunk);
    end else begin
      // Four-bit rows are stored in pairs, each half line holding one row
      row = (ADDR_CALC_W'(walk.chunk) << SLOT_W) + ADDR_CALC_W'(walk.index);
      line = ADDR_CALC_W'(i_view.base) + row * ADDR_CALC_W'(PITCH_DIRECT) +
          (pair ? ADDR_CALC_W'(tile_bytes) >> (SLOT_W - 1) : ADDR_CALC_W'(tile_bytes) >> SLOT_W);
    end
  end

  // Build the request
  always_comb begin
    o_op = '0;
    o_op.tidx = i_pass_idx;
    o_op.chunk = walk.chunk;
    o_op.side = SIDE;
    if (marker) begin
      o_op.kind = OP_END;
      o_op.last = 1'b1;
      o_op.pass_end = 1'b1;
    end else if (scale_phase) begin
      o_op.kind = OP_SCALE;
      o_op.dest = DEST_W'(walk.index);
      o_op.last = op_last;
      o_op.pass_end = op_last;
    end else begin
      o_op.kind = OP_ELEM;
      o_op.dest = DEST_W'(walk.index);
      o_op.last = op_last;
      o_op.pass_end = op_last && walk.chunk == chunk_final;
    end
  end

  assign o_addr = line_addr_t'(line);
  assign o_op_valid = i_pass_valid;
  assign take = o_op_valid && i_op_ready;
  assign o_pass_done = take && o_op.pass_end;

  // Step line by line, chunk by chunk. The ready comes late through the
  // scratchpad's bank arbiter, so the step is kept apart from its select,
  // which stops synthesis from folding the handshake into the increment as
  // a carry in.
  (* keep *) walk_t walk_step;

  always_comb begin
    walk_step = walk;
    if (o_op.pass_end) begin
      walk_step = '0;
    end else if (op_last) begin
      walk_step.index = '0;
      walk_step.chunk = walk.chunk + 1'b1;
    end else begin
      walk_step.index = walk.index + 1'b1;
    end
  end

  assign walk_nxt = take ? walk_step : walk;

  abx_vote #(
      .WIDTH($bits(walk_t))
  ) u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (walk_nxt),
      .o_q    (walk)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A pass always has a line to read in every step
  assert property (o_op_valid && !marker |-> count != '0);
  assert property (o_op_valid && !marker && !scale_phase |-> walk.chunk <= chunk_final);
  // A scale walk is one step long
  assert property (o_op_valid && scale_phase |-> walk.chunk == '0);
`endif

endmodule
