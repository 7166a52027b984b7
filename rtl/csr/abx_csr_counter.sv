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

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [  WIDTH:0] sum;

  assign sum = {1'b0, count_r} + (WIDTH + 1)'(i_inc);

  // Keep increments that meet the clearing read, saturate otherwise
  always_comb begin
    if (i_clear) begin
      count_nxt = WIDTH'(i_inc);
    end else if (sum[WIDTH]) begin
      count_nxt = '1;
    end else begin
      count_nxt = sum[WIDTH-1:0];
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
