// Single-port RAM, layout body

// RAMs of FLOP_BITS or more are built from the platform single-port macros,
// tiled in width and depth. Smaller ones stay flops.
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
    logic [WIDTH-1:0] mem[DEPTH];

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
    // Macro shape by depth
    localparam int MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 :
                                 (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : (MACRO_DEPTH == 64) ? 28 :
                                 (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 256) ? 32 : 39;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;

    // Split the address into macro row and word
    always_comb begin
      addr = MACRO_ADDR_W'(i_addr);
      row_sel = '0;
      if (ROWS > 1) begin
        row_sel = ROW_W'(i_addr >> MACRO_ADDR_W);
      end
      wdata = (COLS * MACRO_WIDTH)'(i_wdata);
    end

    // Keep the row of the last read for the output select
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic enable;
        logic [MACRO_WIDTH-1:0] wword;
        logic [MACRO_WIDTH-1:0] rword;

        assign enable = i_en && row_sel == ROW_W'(row);
        assign wword = wdata[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rword;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr),
              .wd_in  (wword),
              .rd_out (rword)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr),
              .wd_in  (wword),
              .rd_out (rword)
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr),
              .wd_in  (wword),
              .rd_out (rword)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr),
              .wd_in  (wword),
              .rd_out (rword)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (enable),
              .we_in  (i_we),
              .addr_in(addr),
              .wd_in  (wword),
              .rd_out (rword)
          );
        end
      end
    end

    assign o_rdata = WIDTH'(rdata[(ROWS>1)?row_sel_r : 0]);
  end

endmodule : abx_ram_sp
