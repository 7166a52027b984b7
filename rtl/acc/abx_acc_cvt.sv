// Block sum to FP32 conversion

module abx_acc_cvt
  import abx_acc_fp_pkg::*;
#(
    parameter int unsigned IN_W  = 42,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned CTL_W = 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic    [ IN_W-1:0] i_value,
    input  fp_exp_t             i_exponent,
    input  logic                i_nan,
    input  logic    [TAG_W-1:0] i_tag,
    input  logic    [CTL_W-1:0] i_ctl,
    output logic                o_valid,
    output fp32_t               o_value,
    output logic    [TAG_W-1:0] o_tag,
    output logic    [CTL_W-1:0] o_ctl
);

  localparam int unsigned SHIFT_W = EXP_W;

  // Valid flags and control tags of the stages, voted, since a lost or stray value would
  // leave its slot waiting for ever
  logic                 s1_valid;
  logic     [CTL_W-1:0] s1_ctl;
  logic                 s2_valid;
  logic     [CTL_W-1:0] s2_ctl;
  logic                 s3_valid;
  logic     [CTL_W-1:0] s3_ctl;
  logic                 s4_valid;
  logic     [CTL_W-1:0] s4_ctl;

  // Stage 1: magnitude
  logic     [TAG_W-1:0] s1_tag_r;
  logic                 s1_nan_r;
  logic                 s1_sign_r;
  logic     [MAG_W-1:0] s1_magnitude_r;
  fp_exp_t              s1_base_r;

  // Stage 2: leading zeros, exponent and shift
  logic     [TAG_W-1:0] s2_tag_r;
  logic                 s2_nan_r;
  logic                 s2_sign_r;
  logic                 s2_zero_r;
  logic                 s2_overflow_r;
  logic     [      7:0] s2_exponent_r;
  logic     [MAG_W-1:0] s2_magnitude_r;
  fp_exp_t              s2_left_r;

  // Stage 3: normalize
  logic     [TAG_W-1:0] s3_tag_r;
  logic                 s3_nan_r;
  fp_norm_t             s3_norm_r;

  // Stage 4: round
  logic     [TAG_W-1:0] s4_tag_r;
  fp32_t                s4_value_r;

  logic                 sign;
  logic     [ IN_W-1:0] magnitude;

  if (IN_W >= MAG_W) begin : g_check
    $error("abx_acc_cvt needs IN_W below MAG_W");
  end

  // Take the magnitude and the exponent the top magnitude bit would have
  assign sign = i_value[IN_W-1];
  assign magnitude = sign ? -i_value : i_value;

  abx_vote #(
      .WIDTH(1 + CTL_W)
  ) u_s1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_valid, i_valid ? i_ctl : s1_ctl}),
      .o_q    ({s1_valid, s1_ctl})
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_tag_r <= i_tag;
      s1_nan_r <= i_nan;
      s1_sign_r <= sign;
      s1_magnitude_r <= MAG_W'(magnitude);
      s1_base_r <= fp_exp_t'(MAG_W - 1 + 127) + i_exponent;
    end
  end

  // Count the leading zeros and pick the shift. The count and the shift sit in separate
  // stages, because together they do not fit one cycle. Below the normal range the shift
  // no longer depends on the count, since the exponent is pinned at the subnormal one.
  logic    [LZ_W-1:0] zeros;
  fp_exp_t            top_exp;
  fp_exp_t            left;

  assign zeros   = lzc(s1_magnitude_r);
  assign top_exp = s1_base_r - fp_exp_t'(zeros);
  assign left    = (top_exp >= fp_exp_t'(1)) ? fp_exp_t'(zeros) : s1_base_r - fp_exp_t'(1);

  abx_vote #(
      .WIDTH(1 + CTL_W)
  ) u_s2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s1_valid, s1_valid ? s1_ctl : s2_ctl}),
      .o_q    ({s2_valid, s2_ctl})
  );

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_tag_r       <= s1_tag_r;
      s2_nan_r       <= s1_nan_r;
      s2_sign_r      <= s1_sign_r;
      s2_zero_r      <= s1_magnitude_r == '0;
      s2_overflow_r  <= top_exp >= fp_exp_t'(255);
      s2_exponent_r  <= (top_exp >= fp_exp_t'(1)) ? top_exp[7:0] : 8'd0;
      s2_magnitude_r <= s1_magnitude_r;
      s2_left_r      <= left;
    end
  end

  // Shift the leading one to the hidden bit, or right into the subnormal range
  fp_norm_t               norm;
  logic     [SHIFT_W-1:0] right;
  logic     [2*MAG_W-1:0] wide;

  always_comb begin
    right = SHIFT_W'(-s2_left_r);
    if (right > SHIFT_W'(MAG_W + 1)) begin
      right = SHIFT_W'(MAG_W + 1);
    end
    wide = {s2_magnitude_r, {MAG_W{1'b0}}} >> right;
    norm = '0;
    norm.sign = s2_sign_r;
    norm.zero = s2_zero_r;
    norm.overflow = s2_overflow_r;
    norm.exponent = s2_exponent_r;
    if (s2_left_r >= 0) begin
      norm.window = s2_magnitude_r << s2_left_r[LZ_W-1:0];
    end else begin
      norm.window = wide[2*MAG_W-1:MAG_W];
      norm.sticky = wide[MAG_W-1:0] != '0;
    end
  end

  abx_vote #(
      .WIDTH(1 + CTL_W)
  ) u_s3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s2_valid, s2_valid ? s2_ctl : s3_ctl}),
      .o_q    ({s3_valid, s3_ctl})
  );

  always_ff @(posedge i_clk) begin
    if (s2_valid) begin
      s3_tag_r  <= s2_tag_r;
      s3_nan_r  <= s2_nan_r;
      s3_norm_r <= norm;
    end
  end

  // Round once
  abx_vote #(
      .WIDTH(1 + CTL_W)
  ) u_s4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s3_valid, s3_valid ? s3_ctl : s4_ctl}),
      .o_q    ({s4_valid, s4_ctl})
  );

  always_ff @(posedge i_clk) begin
    if (s3_valid) begin
      s4_tag_r <= s3_tag_r;
      if (s3_nan_r) begin
        s4_value_r <= FP32_NAN;
      end else if (s3_norm_r.zero) begin
        s4_value_r <= '0;
      end else begin
        s4_value_r <= fp_round(s3_norm_r);
      end
    end
  end

  assign o_valid = s4_valid;
  assign o_value = s4_value_r;
  assign o_tag   = s4_tag_r;
  assign o_ctl   = s4_ctl;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_valid |-> ##FP_CVT_LAT o_valid);
  assert property (!i_valid |-> ##FP_CVT_LAT !o_valid);
`endif

endmodule
