// ASAP7 RAM macro mapping

module $__ABX_FAKERAM_ (...);
  parameter OPTION_MACRO = 1;
  parameter ABITS = 11;
  parameter WIDTH = 39;

  input PORT_A_CLK;
  input PORT_A_CLK_EN;
  input PORT_A_WR_EN;
  input [ABITS-1:0] PORT_A_ADDR;
  input [WIDTH-1:0] PORT_A_WR_DATA;
  output [WIDTH-1:0] PORT_A_RD_DATA;

  generate
    case (OPTION_MACRO)
      1: fakeram7_2048x39 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      2: fakeram7_256x256 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      3: fakeram7_64x256 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      4: fakeram_256x128 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      5: fakeram_256x64 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      6: fakeram7_128x64 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      7: fakeram7_256x34 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      8: fakeram7_256x32 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      9: fakeram_32x46 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      10: fakeram7_64x28 _TECHMAP_REPLACE_ (.clk(PORT_A_CLK), .ce_in(PORT_A_CLK_EN), .we_in(PORT_A_WR_EN), .addr_in(PORT_A_ADDR), .wd_in(PORT_A_WR_DATA), .rd_out(PORT_A_RD_DATA));
      default: wire _TECHMAP_FAIL_ = 1'b1;
    endcase
  endgenerate
endmodule

module $__ABX_FAKEREGFILE_ (...);
  parameter OPTION_MACRO = 1;
  parameter ABITS = 7;
  parameter WIDTH = 64;

  input PORT_W_CLK;
  input PORT_W_WR_EN;
  input [ABITS-1:0] PORT_W_ADDR;
  input [WIDTH-1:0] PORT_W_WR_DATA;
  input PORT_R_CLK;
  input PORT_R_CLK_EN;
  input [ABITS-1:0] PORT_R_ADDR;
  output [WIDTH-1:0] PORT_R_RD_DATA;

  generate
    case (OPTION_MACRO)
      1: fakeregfile_128x64 _TECHMAP_REPLACE_ (.wclk(PORT_W_CLK), .wen_in(PORT_W_WR_EN), .waddr_in(PORT_W_ADDR), .wdata_in(PORT_W_WR_DATA), .wmask_in({WIDTH{1'b1}}), .rclk(PORT_R_CLK), .ren_in(PORT_R_CLK_EN), .raddr_in(PORT_R_ADDR), .rdata_out(PORT_R_RD_DATA));
      2: fakeregfile_64x64 _TECHMAP_REPLACE_ (.wclk(PORT_W_CLK), .wen_in(PORT_W_WR_EN), .waddr_in(PORT_W_ADDR), .wdata_in(PORT_W_WR_DATA), .wmask_in({WIDTH{1'b1}}), .rclk(PORT_R_CLK), .ren_in(PORT_R_CLK_EN), .raddr_in(PORT_R_ADDR), .rdata_out(PORT_R_RD_DATA));
      3: fakeregfile_32x46 _TECHMAP_REPLACE_ (.wclk(PORT_W_CLK), .wen_in(PORT_W_WR_EN), .waddr_in(PORT_W_ADDR), .wdata_in(PORT_W_WR_DATA), .wmask_in({WIDTH{1'b1}}), .rclk(PORT_R_CLK), .ren_in(PORT_R_CLK_EN), .raddr_in(PORT_R_ADDR), .rdata_out(PORT_R_RD_DATA));
      default: wire _TECHMAP_FAIL_ = 1'b1;
    endcase
  endgenerate
endmodule
