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
    parameter int unsigned PITCH_SCALE_K  = 1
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

  logic                   in_pass_r;
  logic                   scale_phase_r;
  logic [    CHUNK_W-1:0] chunk_r;
  logic [    INDEX_W-1:0] index_r;

  logic                   mx;
  logic                   pair;
  logic                   scale_phase;
  logic [    INDEX_W-1:0] count;
  logic [    CHUNK_W-1:0] chunk_final;
  logic [      BLOCK_W:0] blocks;
  logic                   op_last;
  logic [ADDR_CALC_W-1:0] row;
  logic [ADDR_CALC_W-1:0] line;
  logic [   OFFSET_W-1:0] tile_bytes;
  logic                   take;

  assign mx = FP_ENABLE && i_view.fmt == FMT_MXFP4;
  assign pair = is_pair(i_view.fmt);
  assign scale_phase = in_pass_r ? scale_phase_r : mx;
  assign chunk_final = last_chunk(i_view.fmt, i_view.k_len);
  assign blocks = (BLOCK_W + 1)'((i_view.k_len + KSTEP_W'(BLOCK_ELEMS - 1)) >> $clog2(BLOCK_ELEMS));
  assign tile_bytes = pair ? i_view.tile >> 1 : i_view.tile;

  // Lines in this step of the pass
  always_comb begin
    if (scale_phase) begin
      count = i_view.buffered ? INDEX_W'(i_view.count) : INDEX_W'(blocks);
    end else if (i_view.buffered) begin
      count = INDEX_W'(i_view.count);
    end else begin
      count = chunk_elems(i_view.fmt, i_view.k_len, chunk_r);
    end
  end

  assign op_last = index_r == count - 1'b1;

  // Line address from the panel layout
  always_comb begin
    row  = '0;
    line = '0;
    if (scale_phase) begin
      if (i_view.buffered) begin
        line = ADDR_CALC_W'(i_view.mx_base) + ADDR_CALC_W'(i_view.tile) + ADDR_CALC_W'(index_r);
      end else begin
        line = ADDR_CALC_W'(i_view.mx_base) + ADDR_CALC_W'(index_r) * ADDR_CALC_W'(PITCH_SCALE_K) +
            ADDR_CALC_W'(i_view.tile >> SLOT_W);
      end
    end else if (i_view.buffered) begin
      row = ADDR_CALC_W'(i_view.tile) + ADDR_CALC_W'(index_r);
      line = ADDR_CALC_W'(i_view.base) + row * ADDR_CALC_W'(PITCH_BUFFERED) + ADDR_CALC_W'(chunk_r);
    end else begin
      row = (ADDR_CALC_W'(chunk_r) << (pair ? SLOT_W + 1 : SLOT_W)) + ADDR_CALC_W'(index_r);
      line = ADDR_CALC_W'(i_view.base) + row * ADDR_CALC_W'(PITCH_DIRECT) +
          ADDR_CALC_W'(tile_bytes >> SLOT_W);
    end
  end

  // Build the request
  always_comb begin
    o_op = '0;
    o_op.tidx = i_pass_idx;
    o_op.chunk = chunk_r;
    if (i_view.kill) begin
      o_op.kind = OP_END;
      o_op.last = 1'b1;
      o_op.pass_end = 1'b1;
    end else if (scale_phase) begin
      o_op.kind = OP_SCALE;
      o_op.dest = DEST_W'(index_r);
      o_op.last = op_last;
    end else begin
      o_op.kind = OP_ELEM;
      if (i_view.buffered) begin
        o_op.dest = DEST_W'(index_r);
      end else begin
        o_op.dest   = DEST_W'(pair ? index_r >> 1 : index_r);
        o_op.nib_hi = pair && index_r[0];
      end
      o_op.last = op_last;
      o_op.pass_end = op_last && chunk_r == chunk_final;
    end
  end

  assign o_addr = line_addr_t'(line);
  assign o_op_valid = i_pass_valid;
  assign take = o_op_valid && i_op_ready;
  assign o_pass_done = take && o_op.pass_end;

  // Step through the scale lines, then chunk by chunk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pass_r     <= 1'b0;
      scale_phase_r <= 1'b0;
      chunk_r       <= '0;
      index_r       <= '0;
    end else if (take) begin
      if (o_op.pass_end) begin
        in_pass_r     <= 1'b0;
        scale_phase_r <= 1'b0;
        chunk_r       <= '0;
        index_r       <= '0;
      end else begin
        in_pass_r <= 1'b1;
        if (op_last) begin
          index_r <= '0;
          if (scale_phase) begin
            scale_phase_r <= 1'b0;
          end else begin
            chunk_r <= chunk_r + 1'b1;
          end
        end else begin
          scale_phase_r <= scale_phase;
          index_r <= index_r + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A pass always has a line to read in every step
  assert property (o_op_valid && !i_view.kill |-> count != '0);
  assert property (o_op_valid && !i_view.kill && !scale_phase |-> chunk_r <= chunk_final);
`endif

endmodule
