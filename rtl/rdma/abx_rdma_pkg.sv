// Read engine types

package abx_rdma_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Bus and page geometry
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_LINE_W = PAGE_SHIFT - LINE_SHIFT;
  localparam int unsigned PAGE_LINES = 1 << PAGE_LINE_W;
  localparam int unsigned ADDR_LINE_W = AXI_ADDR_W - LINE_SHIFT;
  localparam int unsigned OFF_W = LINE_SHIFT;
  localparam int unsigned BEATS_W = PAGE_LINE_W + 1;
  localparam int unsigned SEG_BEATS_W = 17 - LINE_SHIFT + 1;
  localparam int unsigned RING_BLOCK_BYTES = 64;
  localparam int unsigned RING_BEATS = RING_BLOCK_BYTES / LINE_BYTES;

  // Read tracker
  localparam int unsigned RD_ENTRIES = AXI_MAX_RD;
  localparam int unsigned ENTRY_W = $clog2(RD_ENTRIES);
  localparam int unsigned ENTRY_CNT_W = ENTRY_W + 1;
  localparam int unsigned RD_OPERAND_LIMIT = RD_ENTRIES - RD_RING_RESERVED;
  // One queue's operand reads hold at most half the tracker, so the reads of a
  // killed queue that are still outstanding leave operand entries to the others.
  localparam int unsigned RD_QUEUE_CAP = RD_ENTRIES / 2;
  localparam int unsigned NUM_IDS = 2 * NUM_QUEUES;
  localparam int unsigned ID_SEL_W = $clog2(NUM_IDS);

  // Load slots
  localparam int unsigned RD_SLOTS = RD_LOAD_SLOTS;
  localparam int unsigned SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned PEND_W = $clog2(RD_ENTRIES * (PAGE_LINES + 1) + 1);

  // Line buffers in front of the scratchpad
  localparam int unsigned LINE_FIFO_DEPTH = RD_LINE_FIFO_DEPTH;
  localparam int unsigned LINE_CNT_W = $clog2(2 * LINE_FIFO_DEPTH + 1);

  // READ_ERROR detail of each operand kind
  localparam logic [7:0] RD_DETAIL_A = 8'd2;
  localparam logic [7:0] RD_DETAIL_B = 8'd3;
  localparam logic [7:0] RD_DETAIL_A_SCALES = 8'd4;
  localparam logic [7:0] RD_DETAIL_B_SCALES = 8'd5;
  localparam logic [7:0] RD_DETAIL_BIAS = 8'd6;
  localparam logic [7:0] RD_DETAIL_SCALE = 8'd7;

  // Load request held by the slot table
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    ctx_t              ctx;
    qid_t              qid;
    ld_kind_e          kind;
    logic [63:0]       addr;
    logic [35:0]       stride;
    logic [15:0]       row_bytes;
    logic [15:0]       rows;
    line_addr_t        dst;
    logic [7:0]        dst_pitch;
    logic              pair_rows;
  } rd_req_t;

  // One burst of a row segment
  typedef struct packed {
    logic                   drop;
    logic                   req_last;
    logic [SLOT_W-1:0]      slot;
    ctx_t                   ctx;
    qid_t                   qid;
    ld_kind_e               kind;
    logic [ADDR_LINE_W-1:0] line_addr;
    logic [BEATS_W-1:0]     beats;
    logic [BEATS_W-1:0]     lines;
    logic                   seg_first;
    logic                   seg_last;
    logic                   extra;
    logic [OFF_W-1:0]       off;
    logic [OFF_W-1:0]       tail;
    line_addr_t             line0;
    logic                   pair_rows;
    logic                   odd_row;
  } rd_burst_t;

  // Tracker entry fields kept in RAM
  typedef struct packed {
    logic [RING_TAG_W-1:0]  tag;
    logic [SLOT_W-1:0]      slot;
    ld_kind_e               kind;
    logic [ADDR_LINE_W-1:0] line_addr;
    logic [7:0]             len;
    logic                   seg_first;
    logic                   seg_last;
    logic                   extra;
    logic [OFF_W-1:0]       off;
    logic [OFF_W-1:0]       tail;
    line_addr_t             line0;
    logic                   pair_rows;
    logic                   odd_row;
  } rd_entry_t;

  // R beat matched to its entry
  typedef struct packed {
    logic                ring;
    logic                dead;
    logic [ID_SEL_W-1:0] id;
    qid_t                qid;
    ctx_t                ctx;
    rd_entry_t           entry;
    logic [7:0]          beat;
    logic                last;
    logic                err;
    line_t               data;
  } rd_beat_t;

  // Realigned line on its way to the scratchpad
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    ctx_t              ctx;
    qid_t              qid;
    line_addr_t        addr;
    logic              pair_rows;
    logic              odd_row;
    logic              half_only;
    line_t             data;
  } rd_line_t;

endpackage
