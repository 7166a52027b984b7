// Element decode for the array and feeder

package abx_array_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Accumulator widths; integer-only builds keep 32 bits
  localparam int unsigned ACC_W = FP_ENABLE ? CELL_ACC_W : 32;
  localparam int unsigned CHK_ACC_W = FP_ENABLE ? CHK_W : 32;

  // Product term of one cell, magnitude or two's complement
  localparam int unsigned TERM_W = FP_ENABLE ? 37 : 16;

  // Drain word on the row OR tree: valid, pass_last, pass_seq, data
  localparam int unsigned DRAIN_W = ACC_W + PASS_SEQ_W + 2;

  // Row drain OR tree, radix 4 with a register per level
  localparam int unsigned OR_RADIX = 4;

  function automatic int unsigned or_tree_levels(input int unsigned count);
    int unsigned levels;
    int unsigned width;
    levels = 0;
    width  = count;
    while (width > 1) begin
      width  = (width + OR_RADIX - 1) / OR_RADIX;
      levels = levels + 1;
    end
    return (levels == 0) ? 1 : levels;
  endfunction

  // E4M3 significand, value = sig << shift in units of 2^-9
  function automatic logic [3:0] e4m3_sig(input logic [6:0] x);
    return {x[6:3] != 4'd0, x[2:0]};
  endfunction

  function automatic logic [3:0] e4m3_shift(input logic [3:0] exponent);
    return (exponent == 4'd0) ? 4'd0 : exponent - 4'd1;
  endfunction

  // E4M3 NaN is S.1111.111
  function automatic logic e4m3_nan(input logic [6:0] x);
    return x == 7'h7f;
  endfunction

  // E2M1 significand, value = sig << shift in units of 2^-1
  function automatic logic [1:0] e2m1_sig(input logic [2:0] x);
    return {x[2:1] != 2'd0, x[0]};
  endfunction

  function automatic logic [1:0] e2m1_shift(input logic [1:0] exponent);
    return (exponent == 2'd0) ? 2'd0 : exponent - 2'd1;
  endfunction

  // E4M3 value in units of 2^-9, signed
  function automatic logic signed [19:0] e4m3_value(input logic [7:0] x);
    logic [18:0] magnitude;
    magnitude = 19'(e4m3_sig(x[6:0])) << e4m3_shift(x[6:3]);
    return x[7] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  // E2M1 value in units of 2^-1, signed
  function automatic logic signed [4:0] e2m1_value(input logic [3:0] x);
    logic [3:0] magnitude;
    magnitude = 4'(e2m1_sig(x[2:0])) << e2m1_shift(x[2:1]);
    return x[3] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  // Error mask for a pass_seq; a control error also blames the one-bit
  // neighbours because the tag that carried the sequence may be the bad bit
  function automatic logic [(1<<PASS_SEQ_W)-1:0] seq_mask(input logic [PASS_SEQ_W-1:0] seq,
                                                          input logic neighbours);
    logic [(1<<PASS_SEQ_W)-1:0] mask;
    mask = '0;
    mask[seq] = 1'b1;
    if (neighbours) begin
      for (int i = 0; i < PASS_SEQ_W; i++) begin
        mask[seq^(PASS_SEQ_W'(1)<<i)] = 1'b1;
      end
    end
    return mask;
  endfunction

endpackage
