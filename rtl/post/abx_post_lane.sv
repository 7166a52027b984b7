// Post-processing lane

module abx_post_lane
  import abx_pkg::*;
  import abx_acc_fp_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    input  logic     [31:0] i_value,
    input  logic            i_is_fp,
    input  fp32_t           i_scale,
    input  fp32_t           i_bias,
    input  act_e            i_act,
    input  fp32_t           i_clamp_lo,
    input  fp32_t           i_clamp_hi,
    input  fmt_out_e        i_out_fmt,
    output logic            o_valid,
    output logic     [31:0] o_value
);

  // Stage counts: convert 2, multiply 5, add 4, activate 1, output 2
  localparam int unsigned CVT_LAT = 2;
  localparam int unsigned MUL_LAT = 5;
  localparam int unsigned SIDE_LAT = CVT_LAT + MUL_LAT;
  localparam int unsigned LAT = SIDE_LAT + FP_ADD_LAT + 3;

  // Operands and controls that wait beside the datapath
  typedef struct packed {
    fp32_t       bias;
    act_e        act;
    fp32_t       clamp_lo;
    fp32_t       clamp_hi;
    fmt_out_e    out_fmt;
    logic [31:0] raw;
  } side_t;

  // Stage 1: integer magnitude
  logic              c1_valid_r;
  logic              c1_is_fp_r;
  logic              c1_sign_r;
  logic  [MAG_W-1:0] c1_magnitude_r;
  fp32_t             c1_value_r;
  fp32_t             c1_scale_r;

  // Stage 2: FP32 value
  logic              c2_valid_r;
  fp32_t             c2_value_r;
  fp32_t             c2_scale_r;

  logic              int_sign;
  logic  [     31:0] int_magnitude;

  assign int_sign = i_value[31];
  assign int_magnitude = int_sign ? -i_value : i_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= i_valid;
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      c1_is_fp_r <= i_is_fp;
      c1_sign_r <= int_sign;
      c1_magnitude_r <= MAG_W'(int_magnitude);
      c1_value_r <= i_value;
      c1_scale_r <= i_scale;
    end
  end

  // Convert INT32 to FP32 to nearest even
  logic     [LZ_W-1:0] zeros;
  fp_norm_t            norm;

  assign zeros = lzc(c1_magnitude_r);
  assign norm = fp_normalize(
      c1_sign_r, c1_magnitude_r, zeros, fp_exp_t'(MAG_W - 1 + 127) - fp_exp_t'(zeros)
  );

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_value_r <= c1_is_fp_r ? c1_value_r : fp_round(norm);
      c2_scale_r <= c1_scale_r;
    end
  end

  // Multiply by the scale; a disabled scale arrives as 1.0
  logic  mul_valid;
  fp32_t product;

  abx_post_fp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (c2_valid_r),
      .i_a      (c2_value_r),
      .i_b      (c2_scale_r),
      .o_valid  (mul_valid),
      .o_product(product)
  );

  // Carry the other controls beside the convert and multiply stages
  logic  side_valid;
  side_t side_in;
  side_t side;

  assign side_in = '{
          bias: i_bias,
          act: i_act,
          clamp_lo: i_clamp_lo,
          clamp_hi: i_clamp_hi,
          out_fmt: i_out_fmt,
          raw: i_value
      };

  abx_pipe #(
      .WIDTH ($bits(side_t)),
      .STAGES(SIDE_LAT)
  ) u_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (side_in),
      .o_valid(side_valid),
      .o_data (side)
  );

  // Add the bias; a disabled bias arrives as -0, which leaves every value unchanged
  localparam int unsigned TAIL_W = $bits(side_t) - 32;
  logic               add_valid;
  fp32_t              sum;
  logic  [TAIL_W-1:0] tail;
  side_t              after_add;

  abx_acc_fp_add #(
      .TAG_W(TAIL_W)
  ) u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (product),
      .i_b    (side.bias),
      .i_tag  (side[TAIL_W-1:0]),
      .o_valid(add_valid),
      .o_sum  (sum),
      .o_tag  (tail)
  );

  assign after_add = {32'd0, tail};

  // Compare as IEEE less-than: false for NaN, and -0 equals +0
  function automatic logic fp_less(fp32_t a, fp32_t b);
    if (fp32_is_nan(a[30:0]) || fp32_is_nan(b[30:0])) begin
      return 1'b0;
    end else if (fp32_is_zero(a[30:0]) && fp32_is_zero(b[30:0])) begin
      return 1'b0;
    end else if (a[31] != b[31]) begin
      return a[31];
    end else if (a[31]) begin
      return a[30:0] > b[30:0];
    end
    return a[30:0] < b[30:0];
  endfunction

  // Stage A: activation
  logic            a_valid_r;
  fp32_t           a_value_r;
  fmt_out_e        a_out_fmt_r;
  logic     [31:0] a_raw_r;
  fp32_t           activated;

  always_comb begin
    activated = sum;
    if (fp32_is_nan(sum[30:0])) begin
      activated = FP32_NAN;
    end else if (after_add.act == ACT_RELU) begin
      activated = sum[31] ? 32'd0 : sum;
    end else if (after_add.act == ACT_CLAMP) begin
      if (fp_less(sum, after_add.clamp_lo)) begin
        activated = after_add.clamp_lo;
      end else if (fp_less(after_add.clamp_hi, sum)) begin
        activated = after_add.clamp_hi;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= add_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid) begin
      a_value_r <= activated;
      a_out_fmt_r <= after_add.out_fmt;
      a_raw_r <= after_add.raw;
    end
  end

  // Stage R: round the significand at the output precision
  logic               r_valid_r;
  fp32_t              r_value_r;
  fmt_out_e           r_out_fmt_r;
  logic        [31:0] r_raw_r;
  logic        [ 8:0] r_rounded_r;
  logic               r_big_r;
  logic               r_subnormal_r;
  logic signed [ 9:0] r_exp_r;

  logic        [ 7:0] field;
  logic        [23:0] significand;
  logic signed [ 9:0] unbiased;
  logic        [ 4:0] shift;
  logic        [ 8:0] rounded;
  logic               big;
  logic               e4m3_subnormal;

  assign field = a_value_r[30:23];
  assign significand = fp32_sig(a_value_r[30:0]);
  assign unbiased = $signed({2'b0, field}) - 10'sd127;

  // INT8 keeps the bits at 2^0 and up, E4M3 four significant bits down to 2^-9
  always_comb begin
    shift = 5'd26;
    big = 1'b0;
    e4m3_subnormal = 1'b0;
    if (a_out_fmt_r == OUT_INT8) begin
      big = unbiased >= 10'sd8;
      if (unbiased >= -10'sd2 && !big) begin
        shift = 5'(10'sd23 - unbiased);
      end
    end else begin
      big = unbiased >= 10'sd9;
      if (unbiased >= -10'sd6) begin
        shift = 5'd20;
      end else begin
        e4m3_subnormal = 1'b1;
        if (unbiased >= -10'sd12) begin
          shift = 5'(10'sd14 - unbiased);
        end
      end
    end
    rounded = round_shift(significand, shift);
  end

  function automatic logic [8:0] round_shift(logic [23:0] value, logic [4:0] amount);
    logic [49:0] wide;
    logic [ 8:0] kept;
    logic        guard;
    logic        rest;
    wide  = {value, 26'd0} >> amount;
    kept  = 9'(wide >> 26);
    guard = wide[25];
    rest  = wide[24:0] != '0;
    return kept + 9'(guard && (rest || kept[0]));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      r_value_r <= a_value_r;
      r_out_fmt_r <= a_out_fmt_r;
      r_raw_r <= a_raw_r;
      r_rounded_r <= rounded;
      r_big_r <= big;
      r_subnormal_r <= e4m3_subnormal;
      r_exp_r <= unbiased;
    end
  end

  // Stage P: saturate and pack
  logic        p_valid_r;
  logic [31:0] p_value_r;
  logic [31:0] packed_value;
  logic [ 7:0] int8_value;
  logic [ 7:0] e4m3_value;
  logic        sign;
  logic        is_nan;
  logic        is_inf;
  logic [ 4:0] e4m3_field;
  logic [ 2:0] e4m3_mantissa;

  assign sign   = r_value_r[31];
  assign is_nan = fp32_is_nan(r_value_r[30:0]);
  assign is_inf = fp32_is_inf(r_value_r[30:0]);

  always_comb begin
    if (is_nan) begin
      int8_value = 8'd0;
    end else if (is_inf || r_big_r) begin
      int8_value = sign ? 8'h80 : 8'h7f;
    end else if (sign) begin
      int8_value = (r_rounded_r >= 9'd128) ? 8'h80 : 8'(-r_rounded_r);
    end else begin
      int8_value = (r_rounded_r >= 9'd127) ? 8'h7f : r_rounded_r[7:0];
    end
  end

  always_comb begin
    e4m3_field = 5'(r_exp_r + 10'sd7);
    e4m3_mantissa = r_rounded_r[2:0];
    if (r_rounded_r[4]) begin
      e4m3_field = 5'(r_exp_r + 10'sd8);
      e4m3_mantissa = 3'd0;
    end
    if (is_nan) begin
      e4m3_value = 8'h7f;
    end else if (is_inf || r_big_r) begin
      e4m3_value = {sign, 7'h7e};
    end else if (r_subnormal_r) begin
      e4m3_value = {sign, 7'(r_rounded_r)};
    end else if (e4m3_field > 5'd15 || (e4m3_field == 5'd15 && e4m3_mantissa == 3'd7)) begin
      e4m3_value = {sign, 7'h7e};
    end else begin
      e4m3_value = {sign, e4m3_field[3:0], e4m3_mantissa};
    end
  end

  always_comb begin
    unique case (r_out_fmt_r)
      OUT_INT32: packed_value = r_raw_r;
      OUT_INT8:  packed_value = {24'd0, int8_value};
      OUT_E4M3:  packed_value = {24'd0, e4m3_value};
      default:   packed_value = r_value_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else begin
      p_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      p_value_r <= packed_value;
    end
  end

  assign o_valid = p_valid_r;
  assign o_value = p_value_r;

  // The multiplier carries the value, the pipe only the other fields
  logic unused;
  assign unused = ^{side_valid, after_add.bias};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_valid |-> ##LAT o_valid);
  assert property (mul_valid == side_valid);
`endif

endmodule
