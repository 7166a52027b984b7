// Single-port RAM, synthesis body

// RAMs of FLOP_BITS or more map to the platform macros through
// abx_ram_lib.txt. Smaller ones stay flops.
module abx_ram_sp #(
    parameter  int WIDTH  = 72,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int FLOP_BITS = 4096;

  if (WIDTH * DEPTH < FLOP_BITS) begin : g_flops
    (* ram_style = "logic" *) logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read into the output register
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end
  end else begin : g_macro
    (* ram_style = "block" *) logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read into the output register
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end
  end

endmodule : abx_ram_sp
