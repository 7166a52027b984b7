// Read-clear event counter

module abx_csr_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [INC_W-1:0] i_inc,
    input  logic             i_clear,
    output logic [WIDTH-1:0] o_value
);

  localparam int LOW_W = INC_W + 1;

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [LOW_W:0] low_sum;
  logic [WIDTH-1:LOW_W] high_next;
  logic high_full;

  // Add the increment to the low bits only and let their carry select the
  // upper bits, which are incremented from the register alone. The increment
  // arrives late, from the log's drop count.
  assign low_sum   = {1'b0, count_r[LOW_W-1:0]} + (LOW_W + 1)'(i_inc);
  assign high_next = count_r[WIDTH-1:LOW_W] + 1'b1;
  assign high_full = &count_r[WIDTH-1:LOW_W];

  // Keep increments that meet the clearing read, saturate otherwise
  always_comb begin
    if (i_clear) begin
      count_nxt = WIDTH'(i_inc);
    end else if (!low_sum[LOW_W]) begin
      count_nxt = {count_r[WIDTH-1:LOW_W], low_sum[LOW_W-1:0]};
    end else if (high_full) begin
      count_nxt = '1;
    end else begin
      count_nxt = {high_next, low_sum[LOW_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_value = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (count_r == '1 && !i_clear |=> count_r == '1);
  assert property (i_clear |=> count_r == WIDTH'($past(i_inc)));
`endif

endmodule : abx_csr_counter
