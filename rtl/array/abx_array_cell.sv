// MAC cell

module abx_array_cell
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  a_op_t               i_a,
    input  b_op_t               i_b,
    output a_op_t               o_a,
    output b_op_t               o_b,
    output logic  [DRAIN_W-1:0] o_drain
);

  // Operand registers
  a_op_t                        a_r;
  b_op_t                        b_r;

  // Multiply stage
  logic        [    TERM_W-1:0] term_nxt;
  logic                         negate_nxt;
  logic        [    TERM_W-1:0] term_r;
  logic                         negate_r;
  logic                         valid_r;
  logic                         last_r;
  logic                         pass_last_r;
  logic        [PASS_SEQ_W-1:0] seq_r;
  logic                         tag_parity_nxt;
  logic                         tag_parity_r;
  logic                         tag_bad;

  // Accumulate stage
  logic        [     ACC_W-1:0] addend;
  logic        [     ACC_W-1:0] sum;
  logic        [     ACC_W-1:0] acc_r;
  logic        [   DRAIN_W-1:0] drain_r;

  // Integer products
  logic signed [          15:0] product_int8;
  logic signed [           8:0] product_int4;
  logic signed [           3:0] a_lo;
  logic signed [           3:0] a_hi;
  logic signed [           3:0] b_lo;
  logic signed [           3:0] b_hi;
  logic        [    TERM_W-1:0] term_fp;
  logic                         negate_fp;

  // Shift the operand chains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_r <= '0;
      b_r <= '0;
    end else begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  assign o_a = a_r;
  assign o_b = b_r;

  // Multiply integer lanes
  assign product_int8 = $signed(a_r.data) * $signed(b_r.data);
  assign a_lo = a_r.data[3:0];
  assign a_hi = a_r.data[7:4];
  assign b_lo = b_r.data[3:0];
  assign b_hi = b_r.data[7:4];
  assign product_int4 = a_lo * b_lo + a_hi * b_hi;

  // Multiply FP lanes
  if (FP_ENABLE) begin : g_fp
    logic [7:0] sig_e4m3;
    logic [4:0] shift_e4m3;
    logic [35:0] mag_e4m3;
    logic [3:0] sig_lo;
    logic [3:0] sig_hi;
    logic [7:0] mag_lo;
    logic [7:0] mag_hi;
    logic signed [9:0] sum_mxfp4;

    assign sig_e4m3 = e4m3_sig(a_r.data[6:0]) * e4m3_sig(b_r.data[6:0]);
    assign shift_e4m3 = 5'(e4m3_shift(a_r.data[6:3])) + 5'(e4m3_shift(b_r.data[6:3]));
    assign mag_e4m3 = 36'(sig_e4m3) << shift_e4m3;

    assign sig_lo = e2m1_sig(a_r.data[2:0]) * e2m1_sig(b_r.data[2:0]);
    assign sig_hi = e2m1_sig(a_r.data[6:4]) * e2m1_sig(b_r.data[6:4]);
    assign mag_lo = 8'(sig_lo) << (3'(e2m1_shift(a_r.data[2:1])) + 3'(e2m1_shift(b_r.data[2:1])));
    assign mag_hi = 8'(sig_hi) << (3'(e2m1_shift(a_r.data[6:5])) + 3'(e2m1_shift(b_r.data[6:5])));

    // Sum the MXFP4 lanes with their signs
    always_comb begin
      sum_mxfp4 = 10'sd0;
      sum_mxfp4 = (a_r.data[3] ^ b_r.data[3]) ? sum_mxfp4 - $signed({2'b0, mag_lo}) :
          sum_mxfp4 + $signed({2'b0, mag_lo});
      sum_mxfp4 = (a_r.data[7] ^ b_r.data[7]) ? sum_mxfp4 - $signed({2'b0, mag_hi}) :
          sum_mxfp4 + $signed({2'b0, mag_hi});
    end

    // E4M3 keeps sign and magnitude so the negate folds into the adder
    always_comb begin
      term_fp   = '0;
      negate_fp = 1'b0;
      if (a_r.ctrl.fmt == FMT_E4M3) begin
        term_fp   = TERM_W'(mag_e4m3);
        negate_fp = a_r.data[7] ^ b_r.data[7];
      end else begin
        term_fp = TERM_W'(sum_mxfp4);
      end
    end
  end else begin : g_int
    assign term_fp   = '0;
    assign negate_fp = 1'b0;
  end

  // Select the product term
  always_comb begin
    term_nxt   = '0;
    negate_nxt = 1'b0;
    if (a_r.ctrl.valid) begin
      unique case (a_r.ctrl.fmt)
        FMT_INT8: term_nxt = TERM_W'(product_int8);
        FMT_INT4: term_nxt = TERM_W'(product_int4);
        default: begin
          term_nxt   = term_fp;
          negate_nxt = negate_fp;
        end
      endcase
    end
  end

  // Protect the tags that leave the checked operand register
  assign tag_parity_nxt = ^{a_r.ctrl.valid, a_r.ctrl.valid && a_r.ctrl.last, a_r.ctrl.pass_last,
                            a_r.ctrl.pass_seq};

  // Register the product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r       <= '0;
      negate_r     <= 1'b0;
      valid_r      <= 1'b0;
      last_r       <= 1'b0;
      pass_last_r  <= 1'b0;
      seq_r        <= '0;
      tag_parity_r <= 1'b0;
    end else begin
      term_r       <= term_nxt;
      negate_r     <= negate_nxt;
      valid_r      <= a_r.ctrl.valid;
      last_r       <= a_r.ctrl.valid && a_r.ctrl.last;
      pass_last_r  <= a_r.ctrl.pass_last;
      seq_r        <= a_r.ctrl.pass_seq;
      tag_parity_r <= tag_parity_nxt;
    end
  end

  // Check the registered tags
  assign tag_bad = ^{valid_r, last_r, pass_last_r, seq_r, tag_parity_r};

  // Accumulate, negating through the carry in
  always_comb begin
    addend = ACC_W'($signed(term_r));
    if (negate_r) begin
      addend = ~addend;
    end
    sum = acc_r + addend + ACC_W'(negate_r);
  end

  // Hand the sum to the drain register at the end of a pass or block. With broken tags
  // the cell cannot tell a pass end, so it neither drains nor keeps its sum: the row then
  // misses this drain or sums short of the check value, and the pass goes bad in the
  // accumulator without a drain outside the row's schedule.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      drain_r <= '0;
    end else begin
      if (tag_bad) begin
        acc_r <= '0;
      end else if (valid_r) begin
        acc_r <= last_r ? '0 : sum;
      end
      drain_r <= (last_r && !tag_bad) ? {1'b1, pass_last_r, seq_r, sum} : '0;
    end
  end

  assign o_drain = drain_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Bubbles carry no product, unless an upset of the tags is flagged
  assert property (!valid_r && !tag_bad |-> term_r == '0 && !negate_r);
  // Only E4M3 uses the negated form
  assert property (negate_r && !tag_bad |-> valid_r);
`endif

endmodule
