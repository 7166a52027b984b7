// Pipelined FP32 multiplier

module abx_post_fp_mul
  import abx_acc_fp_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  fp32_t i_a,
    input  fp32_t i_b,
    output logic  o_valid,
    output fp32_t o_product
);

  localparam int unsigned LAT = 5;
  localparam int unsigned HALF_W = 12;

  // Stage 1: partial products of the 24 x 24 significand multiply
  logic                     s1_valid_r;
  logic                     s1_special_r;
  fp32_t                    s1_special_value_r;
  logic                     s1_sign_r;
  fp_exp_t                  s1_exp_r;
  logic     [24+HALF_W-1:0] s1_low_r;
  logic     [24+HALF_W-1:0] s1_high_r;

  // Stage 2: full product
  logic                     s2_valid_r;
  logic                     s2_special_r;
  fp32_t                    s2_special_value_r;
  logic                     s2_sign_r;
  fp_exp_t                  s2_exp_r;
  logic     [    MAG_W-1:0] s2_product_r;

  // Stage 3: leading zeros and exponent
  logic                     s3_valid_r;
  logic                     s3_special_r;
  fp32_t                    s3_special_value_r;
  logic                     s3_sign_r;
  logic     [     LZ_W-1:0] s3_zeros_r;
  fp_exp_t                  s3_top_exp_r;
  logic     [    MAG_W-1:0] s3_product_r;

  // Stage 4: normalize
  logic                     s4_valid_r;
  logic                     s4_special_r;
  fp32_t                    s4_special_value_r;
  fp_norm_t                 s4_norm_r;

  // Stage 5: round
  logic                     s5_valid_r;
  fp32_t                    s5_product_r;

  // Catch NaN, infinity and zero operands
  logic                     sign;
  logic                     a_zero;
  logic                     b_zero;
  logic                     special;
  fp32_t                    special_value;
  logic     [         23:0] a_sig;
  logic     [         23:0] b_sig;

  assign sign   = i_a[31] ^ i_b[31];
  assign a_zero = fp32_is_zero(i_a[30:0]);
  assign b_zero = fp32_is_zero(i_b[30:0]);
  assign a_sig  = fp32_sig(i_a[30:0]);
  assign b_sig  = fp32_sig(i_b[30:0]);

  always_comb begin
    special = 1'b1;
    special_value = '0;
    if (fp32_is_nan(i_a[30:0]) || fp32_is_nan(i_b[30:0])) begin
      special_value = FP32_NAN;
    end else if (fp32_is_inf(i_a[30:0]) || fp32_is_inf(i_b[30:0])) begin
      special_value = (a_zero || b_zero) ? FP32_NAN : {sign, FP32_INF};
    end else if (a_zero || b_zero) begin
      special_value = {sign, 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_special_r <= special;
      s1_special_value_r <= special_value;
      s1_sign_r <= sign;
      s1_exp_r <= fp_exp_t'(fp32_exp(i_a[30:23])) + fp_exp_t'(fp32_exp(i_b[30:23]));
      s1_low_r <= a_sig * b_sig[HALF_W-1:0];
      s1_high_r <= a_sig * b_sig[23:HALF_W];
    end
  end

  // Add the partial products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_special_r <= s1_special_r;
      s2_special_value_r <= s1_special_value_r;
      s2_sign_r <= s1_sign_r;
      s2_exp_r <= s1_exp_r;
      s2_product_r <= MAG_W'(s1_low_r) + (MAG_W'(s1_high_r) << HALF_W);
    end
  end

  // Count the leading zeros; the leading one at bit 47 - zeros has biased exponent
  // ea + eb - zeros - 126
  logic    [LZ_W-1:0] zeros;
  fp_exp_t            top_exp;

  assign zeros   = lzc(s2_product_r);
  assign top_exp = s2_exp_r - fp_exp_t'(zeros) - fp_exp_t'(126);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_special_r <= s2_special_r;
      s3_special_value_r <= s2_special_value_r;
      s3_sign_r <= s2_sign_r;
      s3_zeros_r <= zeros;
      s3_top_exp_r <= top_exp;
      s3_product_r <= s2_product_r;
    end
  end

  // Normalize in a stage of its own, because the leading-zero count and the
  // shift it drives do not fit one cycle together
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_special_r <= s3_special_r;
      s4_special_value_r <= s3_special_value_r;
      s4_norm_r <= fp_normalize(s3_sign_r, s3_product_r, s3_zeros_r, s3_top_exp_r);
    end
  end

  // Round once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_product_r <= s4_special_r ? s4_special_value_r : fp_round(s4_norm_r);
    end
  end

  assign o_valid   = s5_valid_r;
  assign o_product = s5_product_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_valid |-> ##LAT o_valid);
  assert property (!i_valid |-> ##LAT !o_valid);
`endif

endmodule
