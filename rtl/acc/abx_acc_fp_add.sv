// Pipelined FP32 adder

module abx_acc_fp_add
  import abx_acc_fp_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  fp32_t             i_a,
    input  fp32_t             i_b,
    input  logic  [TAG_W-1:0] i_tag,
    output logic              o_valid,
    output fp32_t             o_sum,
    output logic  [TAG_W-1:0] o_tag
);

  localparam int unsigned SUM_W = 28;
  localparam int unsigned SHIFT_CAP = 31;
  localparam int unsigned ALIGN_W = 27 + SHIFT_CAP;

  // Valid flags and tags are voted, since a lost or stray sum would leave its slot waiting
  // for ever

  // Stage 1: order the operands
  logic                 s1_valid;
  logic     [TAG_W-1:0] s1_tag;
  logic                 s1_special_r;
  fp32_t                s1_special_value_r;
  logic                 s1_sign_r;
  logic                 s1_subtract_r;
  logic     [      7:0] s1_exp_r;
  logic     [     23:0] s1_big_r;
  logic     [     23:0] s1_small_r;
  logic     [      4:0] s1_shift_r;

  // Stage 2: align and add
  logic                 s2_valid;
  logic     [TAG_W-1:0] s2_tag;
  logic                 s2_special_r;
  fp32_t                s2_special_value_r;
  logic                 s2_sign_r;
  logic     [      7:0] s2_exp_r;
  logic     [SUM_W-1:0] s2_sum_r;

  // Stage 3: normalize
  logic                 s3_valid;
  logic     [TAG_W-1:0] s3_tag;
  logic                 s3_special_r;
  fp32_t                s3_special_value_r;
  fp_norm_t             s3_norm_r;

  // Stage 4: round
  logic                 s4_valid;
  logic     [TAG_W-1:0] s4_tag;
  fp32_t                s4_sum_r;

  // Order the operands by magnitude and catch NaN, infinity and zeros
  logic                 swap;
  fp32_t                larger;
  logic     [     30:0] smaller;
  logic     [      7:0] distance;
  logic                 special;
  fp32_t                special_value;

  assign swap = i_b[30:0] > i_a[30:0];
  assign larger = swap ? i_b : i_a;
  assign smaller = swap ? i_a[30:0] : i_b[30:0];
  assign distance = fp32_exp(larger[30:23]) - fp32_exp(smaller[30:23]);

  always_comb begin
    special = 1'b1;
    special_value = '0;
    if (fp32_is_nan(i_a[30:0]) || fp32_is_nan(i_b[30:0])) begin
      special_value = FP32_NAN;
    end else if (fp32_is_inf(i_a[30:0]) && fp32_is_inf(i_b[30:0])) begin
      special_value = (i_a[31] != i_b[31]) ? FP32_NAN : i_a;
    end else if (fp32_is_inf(i_a[30:0])) begin
      special_value = i_a;
    end else if (fp32_is_inf(i_b[30:0])) begin
      special_value = i_b;
    end else if (fp32_is_zero(i_a[30:0]) && fp32_is_zero(i_b[30:0])) begin
      special_value = {i_a[31] && i_b[31], 31'd0};
    end else begin
      special = 1'b0;
    end
  end

  abx_vote #(
      .WIDTH(1 + TAG_W)
  ) u_s1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_valid, i_valid ? i_tag : s1_tag}),
      .o_q    ({s1_valid, s1_tag})
  );

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_special_r <= special;
      s1_special_value_r <= special_value;
      s1_sign_r <= larger[31];
      s1_subtract_r <= i_a[31] ^ i_b[31];
      s1_exp_r <= fp32_exp(larger[30:23]);
      s1_big_r <= fp32_sig(larger[30:0]);
      s1_small_r <= fp32_sig(smaller);
      s1_shift_r <= (distance > 8'(SHIFT_CAP)) ? 5'(SHIFT_CAP) : distance[4:0];
    end
  end

  // Align the smaller significand with guard, round and sticky bits
  logic [ALIGN_W-1:0] aligned_wide;
  logic [  SUM_W-2:0] aligned;
  logic [  SUM_W-1:0] sum;

  assign aligned_wide = {s1_small_r, {(ALIGN_W - 24) {1'b0}}} >> s1_shift_r;
  assign aligned = {aligned_wide[ALIGN_W-1-:26], aligned_wide[ALIGN_W-27:0] != '0};
  assign sum = s1_subtract_r ? {1'b0, s1_big_r, 3'b0} - {1'b0, aligned}
                             : {1'b0, s1_big_r, 3'b0} + {1'b0, aligned};

  abx_vote #(
      .WIDTH(1 + TAG_W)
  ) u_s2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s1_valid, s1_valid ? s1_tag : s2_tag}),
      .o_q    ({s2_valid, s2_tag})
  );

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_special_r <= s1_special_r;
      s2_special_value_r <= s1_special_value_r;
      s2_sign_r <= s1_sign_r;
      s2_exp_r <= s1_exp_r;
      s2_sum_r <= sum;
    end
  end

  // Normalize; an exact cancellation gives +0
  logic     [MAG_W-1:0] magnitude;
  logic     [ LZ_W-1:0] zeros;
  fp_exp_t              top_exp;
  fp_norm_t             norm;

  assign magnitude = {s2_sum_r, {(MAG_W - SUM_W) {1'b0}}};
  assign zeros = lzc(magnitude);
  assign top_exp = fp_exp_t'(s2_exp_r) + fp_exp_t'(1) - fp_exp_t'(zeros);

  always_comb begin
    norm = fp_normalize(s2_sign_r, magnitude, zeros, top_exp);
    if (s2_sum_r == '0) begin
      norm.sign = 1'b0;
    end
  end

  abx_vote #(
      .WIDTH(1 + TAG_W)
  ) u_s3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s2_valid, s2_valid ? s2_tag : s3_tag}),
      .o_q    ({s3_valid, s3_tag})
  );

  always_ff @(posedge i_clk) begin
    if (s2_valid) begin
      s3_special_r <= s2_special_r;
      s3_special_value_r <= s2_special_value_r;
      s3_norm_r <= norm;
    end
  end

  // Round and pick the special result
  abx_vote #(
      .WIDTH(1 + TAG_W)
  ) u_s4 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({s3_valid, s3_valid ? s3_tag : s4_tag}),
      .o_q    ({s4_valid, s4_tag})
  );

  always_ff @(posedge i_clk) begin
    if (s3_valid) begin
      s4_sum_r <= s3_special_r ? s3_special_value_r : fp_round(s3_norm_r);
    end
  end

  assign o_valid = s4_valid;
  assign o_sum   = s4_sum_r;
  assign o_tag   = s4_tag;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Fixed latency
  assert property (i_valid |-> ##FP_ADD_LAT o_valid);
  assert property (!i_valid |-> ##FP_ADD_LAT !o_valid);

  // A finite sum never carries out of the top bit twice
  assert property (s2_valid && !s2_special_r |-> !(s2_sum_r[SUM_W-1] && s2_exp_r == 8'd255));
`endif

endmodule
