// Testbench build constants

package abx_tb_cfg_pkg;
  localparam string BUILD_NAME = abx_cfg_pkg::BUILD_NAME;
  localparam int unsigned BUILD_ID = abx_cfg_pkg::BUILD_ID;
  localparam int unsigned DATA_W = abx_cfg_pkg::AXI_DATA_W;
  localparam int unsigned NUM_QUEUES = abx_cfg_pkg::NUM_QUEUES;
  localparam int unsigned QUEUE_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned ID_W = abx_cfg_pkg::AXI_ID_W;
  localparam int unsigned ADDR_W = abx_cfg_pkg::AXI_ADDR_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
endpackage
