// One-write one-read RAM, layout body

// RAMs of FLOP_BITS or more are built from the platform register-file macros,
// tiled in width and depth. Smaller ones stay flops.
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
    logic [WIDTH-1:0] mem[DEPTH];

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
    // Macro shape by depth
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] waddr;
    logic [MACRO_ADDR_W-1:0] raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;

    // Split the addresses into macro row and word
    always_comb begin
      waddr = MACRO_ADDR_W'(i_waddr);
      raddr = MACRO_ADDR_W'(i_raddr);
      wrow  = '0;
      rrow  = '0;
      if (ROWS > 1) begin
        wrow = ROW_W'(i_waddr >> MACRO_ADDR_W);
        rrow = ROW_W'(i_raddr >> MACRO_ADDR_W);
      end
      wdata = (COLS * MACRO_WIDTH)'(i_wdata);
    end

    // Keep the row of the last read for the output select
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (i_we && wrow == ROW_W'(row)),
              .ren_in   (i_re && rrow == ROW_W'(row)),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (i_we && wrow == ROW_W'(row)),
              .ren_in   (i_re && rrow == ROW_W'(row)),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .wen_in   (i_we && wrow == ROW_W'(row)),
              .ren_in   (i_re && rrow == ROW_W'(row)),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rdata_out(rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign o_rdata = WIDTH'(rdata[(ROWS>1)?rrow_r : 0]);
  end

endmodule : abx_ram_1r1w
