// Top-level testbench classes

package abx_tb_pkg;
  import abx_tb_regs_pkg::*;

  // Widest bus of any build
  localparam int unsigned ABX_MAX_DATA_W = 512;
  localparam int unsigned ABX_MAX_STRB_W = ABX_MAX_DATA_W / 8;

  // AXI codes
  localparam bit [1:0] ABX_AXI_OKAY = 2'b00;
  localparam bit [1:0] ABX_AXI_EXOKAY = 2'b01;
  localparam bit [1:0] ABX_AXI_SLVERR = 2'b10;
  localparam bit [1:0] ABX_AXI_DECERR = 2'b11;
  localparam bit [1:0] ABX_AXI_INCR = 2'b01;

  typedef class abx_ring_mon;
  typedef class abx_scoreboard;

  `include "abx_tb_report.svh"
  `include "abx_host_mem.svh"
  `include "abx_axi_mem_types.svh"
  `include "abx_axil_drv.svh"
  `include "abx_tb_job.svh"
  `include "abx_queue_geom.svh"
  `include "abx_model_hook.svh"
  `include "abx_scoreboard.svh"
  `include "abx_ring_mon.svh"
  `include "abx_ring_drv.svh"
`ifdef ABX_TB_MODEL
  import abx_model_pkg::*;
  `include "abx_model_dpi.svh"
`endif
  `include "abx_tb_model.svh"
endpackage
