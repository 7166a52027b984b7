// Check column cell

module abx_array_chk
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  a_op_t i_a,
    input  bsum_t i_bsum,
    output a_op_t o_a,
    output bsum_t o_bsum,
    output chk_t  o_chk
);

  localparam int unsigned LO_W = (BSUM_W + 9 > CHK_ACC_W) ? CHK_ACC_W : BSUM_W + 9;
  localparam int unsigned HI_W = BSUM_W + 5;

  // Operand registers
  a_op_t                        a_r;
  bsum_t                        bsum_r;

  // Multiply stage
  logic signed [           8:0] factor_lo;
  logic signed [           4:0] factor_hi;
  logic        [           3:0] shift_lo_nxt;
  logic        [           1:0] shift_hi_nxt;
  logic signed [      LO_W-1:0] product_lo_r;
  logic signed [      HI_W-1:0] product_hi_r;
  logic        [           3:0] shift_lo_r;
  logic        [           1:0] shift_hi_r;

  // Align stage
  logic signed [ CHK_ACC_W-1:0] term_nxt;
  logic signed [ CHK_ACC_W-1:0] term_r;

  // Accumulate stage
  logic        [ CHK_ACC_W-1:0] sum;
  logic        [ CHK_ACC_W-1:0] acc_r;
  chk_t                         chk_r;

  // Control beside the multiply and align stages
  logic        [           1:0] valid_r;
  logic        [           1:0] last_r;
  logic        [           1:0] pass_last_r;
  logic        [PASS_SEQ_W-1:0] seq_r          [2];
  logic                         tag_parity_nxt;
  logic        [           1:0] tag_parity_r;
  logic                         tag_bad;

  // Shift the chains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r    <= '0;
      bsum_r <= '0;
    end else begin
      a_r    <= i_a;
      bsum_r <= i_bsum;
    end
  end

  assign o_a    = a_r;
  assign o_bsum = bsum_r;

  // Pick the A factor of each lane
  always_comb begin
    factor_lo    = '0;
    factor_hi    = '0;
    shift_lo_nxt = '0;
    shift_hi_nxt = '0;
    if (a_r.ctrl.valid) begin
      unique case (a_r.ctrl.fmt)
        FMT_INT8: factor_lo = 9'($signed(a_r.data));
        FMT_INT4: begin
          factor_lo = 9'($signed(a_r.data[3:0]));
          factor_hi = 5'($signed(a_r.data[7:4]));
        end
        FMT_E4M3: begin
          if (FP_ENABLE) begin
            factor_lo = a_r.data[7] ? -$signed({5'b0, e4m3_sig(a_r.data[6:0])}) :
                $signed({5'b0, e4m3_sig(a_r.data[6:0])});
            shift_lo_nxt = e4m3_shift(a_r.data[6:3]);
          end
        end
        default: begin
          if (FP_ENABLE) begin
            factor_lo = a_r.data[3] ? -$signed({7'b0, e2m1_sig(a_r.data[2:0])}) :
                $signed({7'b0, e2m1_sig(a_r.data[2:0])});
            factor_hi = a_r.data[7] ? -$signed({3'b0, e2m1_sig(a_r.data[6:4])}) :
                $signed({3'b0, e2m1_sig(a_r.data[6:4])});
            shift_lo_nxt = 4'(e2m1_shift(a_r.data[2:1]));
            shift_hi_nxt = e2m1_shift(a_r.data[6:5]);
          end
        end
      endcase
    end
  end

  // Multiply by the B row sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_lo_r <= '0;
      product_hi_r <= '0;
      shift_lo_r   <= '0;
      shift_hi_r   <= '0;
    end else begin
      product_lo_r <= factor_lo * $signed(bsum_r.sum_lo);
      product_hi_r <= factor_hi * $signed(bsum_r.sum_hi);
      shift_lo_r   <= shift_lo_nxt;
      shift_hi_r   <= shift_hi_nxt;
    end
  end

  // Align the lanes and add them
  assign term_nxt = (CHK_ACC_W'(product_lo_r) <<< shift_lo_r) +
      (CHK_ACC_W'(product_hi_r) <<< shift_hi_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r <= '0;
    end else begin
      term_r <= term_nxt;
    end
  end

  // Accumulate and drain at the end of a pass or block. Broken tags drop the sum and the
  // check value, so the row sum of that pass finds no match.
  assign sum = acc_r + term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      chk_r <= '0;
    end else begin
      if (tag_bad) begin
        acc_r <= '0;
      end else if (valid_r[1]) begin
        acc_r <= last_r[1] ? '0 : sum;
      end
      chk_r <= '0;
      if (last_r[1] && !tag_bad) begin
        chk_r.valid     <= 1'b1;
        chk_r.pass_last <= pass_last_r[1];
        chk_r.pass_seq  <= seq_r[1];
        chk_r.data      <= CHK_W'($signed(sum));
      end
    end
  end

  assign o_chk = chk_r;

  // Carry the control tag beside the datapath, with a parity bit that moves along with it
  assign tag_parity_nxt = ^{a_r.ctrl.valid, a_r.ctrl.valid && a_r.ctrl.last, a_r.ctrl.pass_last,
                            a_r.ctrl.pass_seq};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      last_r       <= '0;
      pass_last_r  <= '0;
      seq_r        <= '{default: '0};
      tag_parity_r <= '0;
    end else begin
      valid_r      <= {valid_r[0], a_r.ctrl.valid};
      last_r       <= {last_r[0], a_r.ctrl.valid && a_r.ctrl.last};
      pass_last_r  <= {pass_last_r[0], a_r.ctrl.pass_last};
      seq_r[0]     <= a_r.ctrl.pass_seq;
      seq_r[1]     <= seq_r[0];
      tag_parity_r <= {tag_parity_r[0], tag_parity_nxt};
    end
  end

  // Check both stages at the second, where an upset of the first arrives unrepaired
  assign tag_bad = ^{valid_r[1], last_r[1], pass_last_r[1], seq_r[1], tag_parity_r[1]};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A drain is always a valid slot, unless an upset of the tags is flagged
  assert property (last_r[1] && !tag_bad |-> valid_r[1]);
`endif

endmodule
