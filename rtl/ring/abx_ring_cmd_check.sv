// Command block field checks

module abx_ring_cmd_check
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic     [15:0] i_m,
    input  logic     [15:0] i_n,
    input  logic     [15:0] i_k,
    input  fmt_in_e         i_in_fmt,
    input  logic            i_trans_a,
    input  logic            i_trans_b,
    input  fmt_out_e        i_out_fmt,
    input  act_e            i_act,
    input  logic            i_bias_en,
    input  logic            i_scale_en,
    input  logic     [ 4:0] i_reserved,
    input  logic     [31:0] i_lda,
    input  logic     [31:0] i_ldb,
    input  logic     [31:0] i_ldd,
    output logic     [ 3:0] o_detail
);

  logic four_bit;
  logic fp_in;
  logic [9:1] fail;

  assign four_bit = i_in_fmt == FMT_INT4 || i_in_fmt == FMT_MXFP4;
  assign fp_in = i_in_fmt == FMT_E4M3 || i_in_fmt == FMT_MXFP4;

  // Evaluate every check in parallel
  assign fail[1] = i_m == '0 || i_n == '0 || i_k == '0;
  assign fail[2] = i_reserved != '0;
  assign fail[3] = fp_in && !FP_ENABLE;
  assign fail[4] = i_act == ACT_BAD;
  assign fail[5] = i_out_fmt == OUT_INT32 &&
      (fp_in || i_scale_en || i_bias_en || i_act != ACT_NONE);
  assign fail[6] = i_trans_a ? i_lda < 32'(i_m) : i_lda < 32'(i_k);
  assign fail[7] = i_trans_b ? i_ldb < 32'(i_k) : i_ldb < 32'(i_n);
  assign fail[8] = i_ldd < 32'(i_n);
  assign fail[9] = four_bit && (i_lda[0] || i_ldb[0]);

  // Report the lowest-numbered failure, 0 when all pass
  always_comb begin
    o_detail = 4'd0;
    for (int check = 9; check >= 1; check--) begin
      if (fail[check]) begin
        o_detail = 4'(check);
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ((o_detail == 4'd0) == (fail == '0));
    assert final (o_detail == 4'd0 || fail[o_detail]);
  end
`endif

endmodule : abx_ring_cmd_check
