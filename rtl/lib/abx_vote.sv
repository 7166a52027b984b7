// Triplicated register

module abx_vote #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Every copy takes the next value each cycle, so an upset in one copy is outvoted at once
  // and written over at the next edge. The keep attribute stops synthesis from merging them.
  (* keep *) logic [2:0][WIDTH-1:0] copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= {3{RESET}};
    end else begin
      copy_r <= {3{i_d}};
    end
  end

  // Take the bitwise majority
  assign o_q = (copy_r[0] & copy_r[1]) | (copy_r[1] & copy_r[2]) | (copy_r[0] & copy_r[2]);

endmodule
