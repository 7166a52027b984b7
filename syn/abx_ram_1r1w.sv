// One-write one-read RAM, synthesis body

// RAMs of FLOP_BITS or more map to the platform register-file macros through
// abx_ram_lib.txt. Smaller ones stay flops.
module abx_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_BITS = 4096;

  if (WIDTH * DEPTH < FLOP_BITS) begin : g_flops
    (* ram_style = "logic" *) logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // Read port, old data on a collision
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end else begin : g_macro
    (* ram_style = "block" *) logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // Read port, old data on a collision
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

endmodule : abx_ram_1r1w
