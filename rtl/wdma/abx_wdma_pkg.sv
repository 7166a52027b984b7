// Write engine types

package abx_wdma_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Bus and page geometry
  localparam int unsigned LINE_SHIFT = $clog2(LINE_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_LINE_W = PAGE_SHIFT - LINE_SHIFT;
  localparam int unsigned PAGE_LINES = 1 << PAGE_LINE_W;
  localparam int unsigned ADDR_LINE_W = AXI_ADDR_W - LINE_SHIFT;
  localparam int unsigned OFF_W = LINE_SHIFT;
  localparam int unsigned STRB_W = LINE_BYTES;

  // WRITE_ERROR detail of a D burst
  localparam logic [7:0] WR_DETAIL_D = 8'd1;

  // Rows of a row block
  localparam int unsigned ROW_BYTES_MAX = SUPER_N * 4;
  localparam int unsigned ROW_BYTES_W = $clog2(ROW_BYTES_MAX) + 1;
  localparam int unsigned ROW_LINES_MAX = ROW_BYTES_MAX / LINE_BYTES;
  localparam int unsigned ROW_BEATS_W = $clog2(ROW_LINES_MAX + 2);
  localparam int unsigned BURST_W = (PAGE_LINE_W + 1 > ROW_BEATS_W) ? PAGE_LINE_W + 1 : ROW_BEATS_W;
  localparam int unsigned RB_ROW_W = ROW_W + 1;
  localparam int unsigned DESC_W = $clog2(MAX_DBUFS);
  localparam int unsigned PITCH_W = 34;
  localparam int unsigned PRODUCT_W = 16 + PITCH_W;

  // Write tracker and credits
  localparam int unsigned WR_ENTRIES = AXI_MAX_WR;
  localparam int unsigned WENTRY_W = $clog2(WR_ENTRIES);
  localparam int unsigned WCNT_W = WENTRY_W + 1;
  localparam int unsigned WR_D_LIMIT = WR_ENTRIES - WR_CMPL_RESERVED;
  // One queue's D bursts hold at most half the tracker
  localparam int unsigned WR_QUEUE_CAP = WR_ENTRIES / 2;
  localparam int unsigned NUM_IDS = 2 * NUM_QUEUES;
  localparam int unsigned ID_SEL_W = $clog2(NUM_IDS);

  // Buffers. The W buffer holds two pages, so that a joined burst of a whole page
  // fills while the one before it is sent.
  localparam int unsigned WBUF_BEATS = 2 * PAGE_LINES;
  localparam int unsigned WBUF_W = $clog2(WBUF_BEATS);
  localparam int unsigned WBUF_CNT_W = WBUF_W + 1;
  localparam int unsigned DBURST_DEPTH = WR_DBURST_DEPTH;
  localparam int unsigned PREFETCH_DEPTH = WR_PREFETCH_DEPTH;
  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned CW_MAX_BEATS = 64 / LINE_BYTES + 1;
  localparam int unsigned CW_BEATS_W = $clog2(CW_MAX_BEATS + 1);
  localparam int unsigned CW_BEAT_DEPTH = 2 * CW_MAX_BEATS;
  localparam int unsigned CW_BURST_DEPTH = 4;
  localparam int unsigned PEND_CNT_W = 8;

  // One D row of a row block
  typedef struct packed {
    logic                   end_only;
    ctx_t                   ctx;
    qid_t                   qid;
    logic                   slot;
    logic [RB_ROW_W-1:0]    row;
    logic [63:0]            addr;
    logic [ROW_BYTES_W-1:0] row_bytes;
    logic                   joins_next;
    logic                   rb_last;
    logic                   job_last;
  } wr_row_t;

  // A row with its beats worked out, waiting for its line reads
  typedef struct packed {
    logic                   end_only;
    ctx_t                   ctx;
    logic                   slot;
    logic [RB_ROW_W-1:0]    row;
    logic [ROW_BEATS_W-1:0] lines;
    logic                   extra;
    logic [OFF_W-1:0]       off;
    logic [OFF_W:0]         end_pos;
    logic                   merge;
    logic                   hold;
    logic                   release_held;
    logic                   rb_last;
    logic                   job_last;
  } wr_issue_t;

  // Travels beside a scratchpad read, or alone for a beat without a line
  typedef struct packed {
    logic             read;
    logic             beat;
    logic             first;
    logic             last;
    logic [OFF_W-1:0] off;
    logic [OFF_W:0]   end_pos;
    logic             merge;
    logic             hold;
    logic             release_held;
    ctx_t             ctx;
    logic             rb_end;
    logic             slot;
    logic             job_last;
  } wr_token_t;

  // D burst whose beats go into the W buffer in order
  typedef struct packed {
    ctx_t                   ctx;
    qid_t                   qid;
    logic [ADDR_LINE_W-1:0] line_addr;
    logic [BURST_W-1:0]     beats;
  } wr_dburst_t;

  // Completion burst
  typedef struct packed {
    logic [CW_TAG_W-1:0]    tag;
    qid_t                   qid;
    logic [ADDR_LINE_W-1:0] line_addr;
    logic [CW_BEATS_W-1:0]  beats;
    logic                   last;
  } wr_cburst_t;

  // W channel work in AW order
  typedef enum logic [1:0] {
    WQ_D       = 2'd0,
    WQ_CW      = 2'd1,
    WQ_DISCARD = 2'd2
  } wq_kind_e;

  typedef struct packed {
    wq_kind_e           kind;
    ctx_t               ctx;
    logic [BURST_W-1:0] beats;
  } wr_wq_t;

  typedef struct packed {
    line_t             data;
    logic [STRB_W-1:0] strb;
  } wr_beat_t;

endpackage
