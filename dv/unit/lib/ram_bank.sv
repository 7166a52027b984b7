// Generate-loop RAM bank

// Stands in for a unit that builds a bank from several RAM wrappers, so the
// testbench can reach one through a generate scope.
module ram_bank #(
    parameter int LANES = 4,
    parameter int WIDTH = 72,
    parameter int DEPTH = 8
) (
    input  logic                                clk,
    input  logic                                en,
    input  logic                                we,
    input  logic [$clog2(DEPTH)-1:0]            addr,
    input  logic [        LANES-1:0][WIDTH-1:0] wdata,
    output logic [        LANES-1:0][WIDTH-1:0] rdata
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    abx_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata[lane]),
        .o_rdata(rdata[lane])
    );
  end

endmodule : ram_bank
