// Build configuration

package abx_cfg_pkg;

`ifdef ABX_BUILD_FV
  // Formal harness build: the small build with two queues and two contexts. It is
  // no shipped build and only the walker proof selects it.
  localparam string BUILD_NAME = "fv";
  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned ARRAY_ROWS = 8;
  localparam int unsigned ARRAY_COLS = 8;
  localparam int unsigned SUPER_M = 32;
  localparam int unsigned SUPER_N = 64;
  localparam int unsigned K_STEP = 64;
  localparam int unsigned SPAD_BYTES = 32 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 2;
  localparam bit FP_ENABLE = 1'b1;
  localparam int unsigned POST_LANES = 4;
`elsif ABX_BUILD_PNR
  // Layout build: each unit is laid out alone at these sizes to keep a run near
  // 30,000 cells. It is no shipped build and no test selects it.
  localparam string BUILD_NAME = "pnr";
  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned ARRAY_ROWS = 4;
  localparam int unsigned ARRAY_COLS = 8;
  localparam int unsigned SUPER_M = 32;
  localparam int unsigned SUPER_N = 32;
  localparam int unsigned K_STEP = 64;
  localparam int unsigned SPAD_BYTES = 32 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 2;
  localparam bit FP_ENABLE = 1'b1;
  localparam int unsigned POST_LANES = 2;
`elsif ABX_BUILD_GL
  // Gate-level build: the smallest sizes that still run an INT8 job, so that the
  // synthesized netlist fits a gate-level simulation. It has the edge build's
  // formats and line width, and the model knows it by the edge build's ID.
  localparam string BUILD_NAME = "gl";
  localparam int unsigned BUILD_ID = 1;
  localparam int unsigned ARRAY_ROWS = 4;
  localparam int unsigned ARRAY_COLS = 8;
  localparam int unsigned SUPER_M = 32;
  localparam int unsigned SUPER_N = 32;
  localparam int unsigned K_STEP = 64;
  localparam int unsigned SPAD_BYTES = 16 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 2;
  localparam bit FP_ENABLE = 1'b0;
  localparam int unsigned POST_LANES = 2;
`elsif ABX_BUILD_PNR_MIN
  // Reduced layout build for the units past 40,000 cells at the sizes above,
  // with the integer formats only. Two rows and eight columns on the 256-bit
  // port are the fewest that the units support. It is no shipped build and no
  // test selects it.
  localparam string BUILD_NAME = "pnr_min";
  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned ARRAY_ROWS = 2;
  localparam int unsigned ARRAY_COLS = 8;
  localparam int unsigned SUPER_M = 32;
  localparam int unsigned SUPER_N = 32;
  localparam int unsigned K_STEP = 64;
  localparam int unsigned SPAD_BYTES = 32 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 2;
  localparam bit FP_ENABLE = 1'b0;
  localparam int unsigned POST_LANES = 1;
`elsif ABX_BUILD_EDGE
  localparam string BUILD_NAME = "edge";
  localparam int unsigned BUILD_ID = 1;
  localparam int unsigned ARRAY_ROWS = 32;
  localparam int unsigned ARRAY_COLS = 16;
  localparam int unsigned SUPER_M = 128;
  localparam int unsigned SUPER_N = 128;
  localparam int unsigned K_STEP = 256;
  localparam int unsigned SPAD_BYTES = 256 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 4;
  localparam bit FP_ENABLE = 1'b0;
  localparam int unsigned POST_LANES = 8;
`elsif ABX_BUILD_SMALL
  // Reduced simulation build with every format enabled
  localparam string BUILD_NAME = "small";
  localparam int unsigned BUILD_ID = 2;
  localparam int unsigned ARRAY_ROWS = 8;
  localparam int unsigned ARRAY_COLS = 8;
  localparam int unsigned SUPER_M = 32;
  localparam int unsigned SUPER_N = 64;
  localparam int unsigned K_STEP = 64;
  localparam int unsigned SPAD_BYTES = 32 * 1024;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned NUM_QUEUES = 4;
  localparam bit FP_ENABLE = 1'b1;
  localparam int unsigned POST_LANES = 4;
`elsif ABX_BUILD_WIDE
  // Reduced simulation build with the server's port, queues, formats and row width.
  // The model knows it by the server's ID, because it shares every size that the
  // model reads.
  localparam string BUILD_NAME = "wide";
  localparam int unsigned BUILD_ID = 0;
  localparam int unsigned ARRAY_ROWS = 8;
  localparam int unsigned ARRAY_COLS = 32;
  localparam int unsigned SUPER_M = 64;
  localparam int unsigned SUPER_N = 256;
  localparam int unsigned K_STEP = 128;
  localparam int unsigned SPAD_BYTES = 256 * 1024;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned NUM_QUEUES = 8;
  localparam bit FP_ENABLE = 1'b1;
  localparam int unsigned POST_LANES = 16;
`else
  localparam string BUILD_NAME = "server";
  localparam int unsigned BUILD_ID = 0;
  localparam int unsigned ARRAY_ROWS = 64;
  localparam int unsigned ARRAY_COLS = 32;
  localparam int unsigned SUPER_M = 256;
  localparam int unsigned SUPER_N = 256;
  localparam int unsigned K_STEP = 512;
  localparam int unsigned SPAD_BYTES = 1024 * 1024;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned NUM_QUEUES = 8;
  localparam bit FP_ENABLE = 1'b1;
  localparam int unsigned POST_LANES = 16;
`endif

  // Sizes common to every build
`ifdef ABX_BUILD_FV
  localparam int unsigned NUM_CTX = 2;
`elsif ABX_BUILD_PNR
  localparam int unsigned NUM_CTX = 2;
`elsif ABX_BUILD_GL
  localparam int unsigned NUM_CTX = 2;
`elsif ABX_BUILD_PNR_MIN
  localparam int unsigned NUM_CTX = 2;
`else
  localparam int unsigned NUM_CTX = 8;
`endif
`ifdef ABX_BUILD_PNR_MIN
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned MAX_JOBS_PER_QUEUE = 2;
  localparam int unsigned MAX_DBUFS = 2;
  localparam int unsigned MAX_CHAIN = 4;
`else
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned MAX_JOBS_PER_QUEUE = 4;
  localparam int unsigned MAX_DBUFS = 8;
  localparam int unsigned MAX_CHAIN = 10;
`endif
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_MAX_RD = 64;
  localparam int unsigned CSR_ADDR_W = 16;

  // Trackers and buffers of the read engine, write engine and feeder. The
  // reduced layout build shrinks them, because at a 256-bit line their flops
  // make up most of those units.
`ifdef ABX_BUILD_PNR_MIN
  localparam int unsigned AXI_MAX_WR = 16;
  localparam int unsigned RD_LOAD_SLOTS = 4;
  localparam int unsigned RD_LINE_FIFO_DEPTH = 2;
  localparam int unsigned WR_DBURST_DEPTH = 4;
  localparam int unsigned WR_PREFETCH_DEPTH = 2;
  localparam int unsigned FEED_RSP_DEPTH = 4;
`else
  localparam int unsigned AXI_MAX_WR = 32;
  localparam int unsigned RD_LOAD_SLOTS = 16;
  localparam int unsigned RD_LINE_FIFO_DEPTH = 8;
  localparam int unsigned WR_DBURST_DEPTH = 16;
  localparam int unsigned WR_PREFETCH_DEPTH = 4;
  localparam int unsigned FEED_RSP_DEPTH = 8;
`endif

endpackage
