// Block sum to FP32 conversion

module abx_acc_cvt
  import abx_acc_fp_pkg::*;
#(
    parameter int unsigned IN_W  = 42,
    parameter int unsigned TAG_W = 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic    [ IN_W-1:0] i_value,
    input  fp_exp_t             i_exponent,
    input  logic                i_nan,
    input  logic    [TAG_W-1:0] i_tag,
    output logic                o_valid,
    output fp32_t               o_value,
    output logic    [TAG_W-1:0] o_tag
);

  // Stage 1: magnitude
  logic                 s1_valid_r;
  logic     [TAG_W-1:0] s1_tag_r;
  logic                 s1_nan_r;
  logic                 s1_sign_r;
  logic     [MAG_W-1:0] s1_magnitude_r;
  fp_exp_t              s1_exponent_r;

  // Stage 2: normalize
  logic                 s2_valid_r;
  logic     [TAG_W-1:0] s2_tag_r;
  logic                 s2_nan_r;
  fp_norm_t             s2_norm_r;

  // Stage 3: round
  logic                 s3_valid_r;
  logic     [TAG_W-1:0] s3_tag_r;
  fp32_t                s3_value_r;

  logic                 sign;
  logic     [ IN_W-1:0] magnitude;

  if (IN_W >= MAG_W) begin : g_check
    $error("abx_acc_cvt needs IN_W below MAG_W");
  end

  // Take the magnitude
  assign sign = i_value[IN_W-1];
  assign magnitude = sign ? -i_value : i_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_tag_r <= i_tag;
      s1_nan_r <= i_nan;
      s1_sign_r <= sign;
      s1_magnitude_r <= MAG_W'(magnitude);
      s1_exponent_r <= i_exponent;
    end
  end

  // Place the leading one; an exact zero converts to +0
  logic     [LZ_W-1:0] zeros;
  fp_exp_t             top_exp;
  fp_norm_t            norm;

  assign zeros = lzc(s1_magnitude_r);
  assign top_exp = fp_exp_t'(MAG_W - 1 + 127) - fp_exp_t'(zeros) + s1_exponent_r;
  assign norm = fp_normalize(s1_sign_r, s1_magnitude_r, zeros, top_exp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_tag_r  <= s1_tag_r;
      s2_nan_r  <= s1_nan_r;
      s2_norm_r <= norm;
    end
  end

  // Round once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_tag_r <= s2_tag_r;
      if (s2_nan_r) begin
        s3_value_r <= FP32_NAN;
      end else if (s2_norm_r.zero) begin
        s3_value_r <= '0;
      end else begin
        s3_value_r <= fp_round(s2_norm_r);
      end
    end
  end

  assign o_valid = s3_valid_r;
  assign o_value = s3_value_r;
  assign o_tag   = s3_tag_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_valid |-> ##3 o_valid);
  assert property (!i_valid |-> ##3 !o_valid);
`endif

endmodule
