// FP32 rounding helpers

package abx_acc_fp_pkg;

  localparam int unsigned FP_W = 32;
  localparam int unsigned MAG_W = 48;
  localparam int unsigned LZ_W = 6;
  localparam int unsigned EXP_W = 12;

  localparam logic [31:0] FP32_NAN = 32'h7fc0_0000;
  localparam logic [30:0] FP32_INF = 31'h7f80_0000;

  // Adder and converter latencies in cycles
  localparam int unsigned FP_ADD_LAT = 4;
  localparam int unsigned FP_CVT_LAT = 4;

  typedef logic [FP_W-1:0] fp32_t;
  typedef logic signed [EXP_W-1:0] fp_exp_t;

  // Normalized magnitude ready for rounding; bit MAG_W-1 is the hidden bit
  typedef struct packed {
    logic             sign;
    logic             zero;
    logic             overflow;
    logic [7:0]       exponent;
    logic [MAG_W-1:0] window;
    logic             sticky;
  } fp_norm_t;

  // Classify a value by its bits below the sign
  function automatic logic fp32_is_nan(logic [30:0] x);
    return x[30:23] == 8'hff && x[22:0] != '0;
  endfunction

  function automatic logic fp32_is_inf(logic [30:0] x);
    return x == FP32_INF;
  endfunction

  function automatic logic fp32_is_zero(logic [30:0] x);
    return x == '0;
  endfunction

  // Significand with the hidden bit, and the exponent of a subnormal as 1
  function automatic logic [23:0] fp32_sig(logic [30:0] x);
    return {x[30:23] != 8'd0, x[22:0]};
  endfunction

  function automatic logic [7:0] fp32_exp(logic [7:0] field);
    return (field == 8'd0) ? 8'd1 : field;
  endfunction

  // Count leading zeros of a magnitude, MAG_W for zero. The count is built as a tree of
  // pairs, because a priority chain over the magnitude is too deep for one cycle. A one
  // placed just below the magnitude makes a zero count as MAG_W.
  localparam int unsigned LZ_SPAN = 2 ** LZ_W;

  function automatic logic [LZ_W-1:0] lzc(logic [MAG_W-1:0] value);
    logic [LZ_SPAN-1:0]           any;
    logic [LZ_SPAN-1:0][LZ_W-1:0] count;
    any   = {value, 1'b1, {(LZ_SPAN - MAG_W - 1) {1'b0}}};
    count = '0;
    for (int level = 0; level < LZ_W; level++) begin
      for (int group = 0; group < (LZ_SPAN >> (level + 1)); group++) begin
        count[group] = any[2*group+1] ? count[2*group+1] : (count[2*group] | LZ_W'(1 << level));
        any[group]   = any[2*group+1] || any[2*group];
      end
    end
    return count[0];
  endfunction

  // Shift the leading one to the hidden bit, or as far as the smallest
  // exponent allows. top_exp is the biased exponent the result would have
  // with its leading one as the hidden bit.
  function automatic fp_norm_t fp_normalize(logic sign, logic [MAG_W-1:0] magnitude,
                                            logic [LZ_W-1:0] zeros, fp_exp_t top_exp);
    fp_norm_t               norm;
    fp_exp_t                left;
    logic     [2*MAG_W-1:0] wide;
    int                     right;
    norm          = '0;
    norm.sign     = sign;
    norm.zero     = magnitude == '0;
    norm.overflow = top_exp >= fp_exp_t'(255);
    if (top_exp >= fp_exp_t'(1)) begin
      norm.exponent = top_exp[7:0];
      left = fp_exp_t'(zeros);
    end else begin
      norm.exponent = 8'd0;
      left = fp_exp_t'(zeros) + top_exp - fp_exp_t'(1);
    end
    if (left >= 0) begin
      norm.window = magnitude << left[LZ_W-1:0];
    end else begin
      right = -int'(left);
      if (right > MAG_W + 1) begin
        right = MAG_W + 1;
      end
      wide = {magnitude, {MAG_W{1'b0}}} >> right;
      norm.window = wide[2*MAG_W-1:MAG_W];
      norm.sticky = wide[MAG_W-1:0] != '0;
    end
    return norm;
  endfunction

  // Round to nearest even and pack
  function automatic fp32_t fp_round(fp_norm_t norm);
    logic [23:0] kept;
    logic        guard;
    logic        rest;
    logic        increment;
    logic [30:0] packed_value;
    kept = norm.window[MAG_W-1-:24];
    guard = norm.window[MAG_W-25];
    rest = (norm.window[MAG_W-26:0] != '0) || norm.sticky;
    increment = guard && (rest || kept[0]);
    packed_value = {(kept[23] ? norm.exponent : 8'd0), kept[22:0]} + 31'(increment);
    if (norm.zero) begin
      return {norm.sign, 31'd0};
    end else if (norm.overflow) begin
      return {norm.sign, FP32_INF};
    end
    return {norm.sign, packed_value};
  endfunction

endpackage
