// Shared types and records

package abx_pkg;

  import abx_cfg_pkg::*;

  // Derived sizes
  localparam int unsigned LINE_BYTES = AXI_DATA_W / 8;
  localparam int unsigned LINE_W = AXI_DATA_W;
  localparam int unsigned CW_PER_LINE = LINE_BYTES / 8;
  localparam int unsigned CW_W = 72;
  localparam int unsigned SPAD_LINES = SPAD_BYTES / LINE_BYTES;
  localparam int unsigned SPAD_LINE_W = $clog2(SPAD_LINES);
  localparam int unsigned BANK_LINES = SPAD_LINES / NUM_BANKS;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_LINE_W = $clog2(BANK_LINES);
  localparam int unsigned SCRUB_INTERVAL_W = 24;
  localparam int unsigned QUEUE_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned ROW_W = $clog2(ARRAY_ROWS);
  localparam int unsigned COL_W = $clog2(ARRAY_COLS);
  localparam int unsigned TILES_M = SUPER_M / ARRAY_ROWS;
  localparam int unsigned TILES_N = SUPER_N / ARRAY_COLS;
  localparam int unsigned TILES = TILES_M * TILES_N;
  localparam int unsigned TILE_W = $clog2(TILES);
  localparam int unsigned KSTEP_W = $clog2(K_STEP) + 1;
  localparam int unsigned SUPER_M_W = $clog2(SUPER_M) + 1;
  localparam int unsigned SUPER_N_W = $clog2(SUPER_N) + 1;
  localparam int unsigned POST_W = $clog2(POST_LANES);

  // Drain halves of an array row
  localparam int unsigned DRAIN_HALVES = 2;
  localparam int unsigned HALF_COLS = ARRAY_COLS / DRAIN_HALVES;

  // Request counts on the memory port
  localparam int unsigned RD_RING_RESERVED = 8;
  localparam int unsigned WR_CMPL_RESERVED = 8;
  localparam int unsigned OPERAND_ID_BASE = NUM_QUEUES;

  // Datapath widths
  localparam int unsigned OP_W = 8;
  localparam int unsigned CELL_ACC_W = 42;
  localparam int unsigned BSUM_W = 26;
  localparam int unsigned CHK_W = 48;
  localparam int unsigned PASS_SEQ_W = 2;
  localparam int unsigned PASS_ID_W = 4;
  localparam int unsigned LD_TAG_W = 5;
  localparam int unsigned CW_TAG_W = 7;
  localparam int unsigned SPAD_RD_LAT = 4;

  // Scratchpad regions, in lines
  localparam int unsigned A_PITCH_NT = K_STEP / LINE_BYTES;
  localparam int unsigned A_PITCH_T = SUPER_M / LINE_BYTES;
  localparam int unsigned B_PITCH_NT = SUPER_N / LINE_BYTES;
  localparam int unsigned B_PITCH_T = K_STEP / LINE_BYTES;
  localparam int unsigned PANEL_A_LINES = SUPER_M * K_STEP / LINE_BYTES;
  localparam int unsigned PANEL_B_LINES = SUPER_N * K_STEP / LINE_BYTES;
  localparam int unsigned PSUM_ROW_LINES = ARRAY_COLS * 4 / LINE_BYTES;
  localparam int unsigned PSUM_TILE_LINES = ARRAY_ROWS * PSUM_ROW_LINES;
  localparam int unsigned STAGE_ROW_LINES = SUPER_N * 4 / LINE_BYTES;
  localparam int unsigned STAGE_SLOT_LINES = ARRAY_ROWS * STAGE_ROW_LINES;
  localparam int unsigned VEC_LINES = SUPER_N * 4 / LINE_BYTES;
  localparam int unsigned MX_PITCH_NT = 1;
  localparam int unsigned MX_PITCH_A_T = (SUPER_M > LINE_BYTES) ? SUPER_M / LINE_BYTES : 1;
  localparam int unsigned MX_PITCH_B_T = (SUPER_N > LINE_BYTES) ? SUPER_N / LINE_BYTES : 1;
  localparam int unsigned MX_A_LINES = (SUPER_M > (K_STEP / 32) * MX_PITCH_A_T) ?
      SUPER_M : (K_STEP / 32) * MX_PITCH_A_T;
  localparam int unsigned MX_B_LINES = (SUPER_N > (K_STEP / 32) * MX_PITCH_B_T) ?
      SUPER_N : (K_STEP / 32) * MX_PITCH_B_T;
  localparam int unsigned MX_HALF_LINES = FP_ENABLE ? MX_A_LINES + MX_B_LINES : 0;

  localparam int unsigned A_BASE = 0;
  localparam int unsigned B_BASE = A_BASE + 2 * PANEL_A_LINES;
  localparam int unsigned PSUM_BASE = B_BASE + 2 * PANEL_B_LINES;
  localparam int unsigned STAGE_BASE = PSUM_BASE + TILES * PSUM_TILE_LINES;
  localparam int unsigned VEC_BASE = STAGE_BASE + 2 * STAGE_SLOT_LINES;
  localparam int unsigned MX_BASE = VEC_BASE + 2 * 2 * VEC_LINES;
  localparam int unsigned SPAD_USED_LINES = MX_BASE + 2 * MX_HALF_LINES;

  typedef logic [SPAD_LINE_W-1:0] line_addr_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [QUEUE_W-1:0] qid_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;

  // Formats
  typedef enum logic [1:0] {
    FMT_INT8  = 2'd0,
    FMT_INT4  = 2'd1,
    FMT_E4M3  = 2'd2,
    FMT_MXFP4 = 2'd3
  } fmt_in_e;

  typedef enum logic [1:0] {
    OUT_INT32 = 2'd0,
    OUT_INT8  = 2'd1,
    OUT_E4M3  = 2'd2,
    OUT_FP32  = 2'd3
  } fmt_out_e;

  typedef enum logic [1:0] {
    ACT_NONE  = 2'd0,
    ACT_RELU  = 2'd1,
    ACT_CLAMP = 2'd2,
    ACT_BAD   = 2'd3
  } act_e;

  // Status codes written to the status block
  typedef enum logic [7:0] {
    ST_OK              = 8'h00,
    ST_ABORTED         = 8'h01,
    ST_BUDGET          = 8'h02,
    ST_CHECKSUM        = 8'h03,
    ST_POISON          = 8'h04,
    ST_READ_ERROR      = 8'h05,
    ST_WRITE_ERROR     = 8'h06,
    ST_CHAIN_INDEX     = 8'h10,
    ST_CHAIN_LENGTH    = 8'h11,
    ST_CHAIN_INDIRECT  = 8'h12,
    ST_CHAIN_DIRECTION = 8'h13,
    ST_CHAIN_SHORT     = 8'h14,
    ST_CHAIN_DBUF      = 8'h15,
    ST_CMD_ALIGN       = 8'h16,
    ST_CMD_INVALID     = 8'h17
  } status_e;

  // Details of the CHECKSUM status
  localparam logic [7:0] CSUM_DETAIL_RETRY = 8'd1;
  localparam logic [7:0] CSUM_DETAIL_PARITY = 8'd2;

  // Descriptor flags
  localparam logic [15:0] DESC_F_NEXT = 16'h0001;
  localparam logic [15:0] DESC_F_WRITE = 16'h0002;
  localparam logic [15:0] DESC_F_INDIRECT = 16'h0004;
  localparam logic [15:0] USED_F_NO_NOTIFY = 16'h0001;

  // Format word, bit 0 at the right
  typedef struct packed {
    logic [4:0] reserved;
    logic       ordered;
    logic       scale_en;
    logic       bias_en;
    act_e       act;
    fmt_out_e   out_fmt;
    logic       trans_b;
    logic       trans_a;
    fmt_in_e    in_fmt;
  } fmt_word_t;

  // Command block as it lies in memory, byte 0 in bits 7:0
  typedef struct packed {
    logic [31:0] clamp_hi;
    logic [31:0] clamp_lo;
    logic [63:0] scale_addr;
    logic [63:0] bias_addr;
    logic [63:0] b_addr;
    logic [63:0] a_addr;
    logic [31:0] budget;
    logic [31:0] ldd;
    logic [31:0] ldb;
    logic [31:0] lda;
    fmt_word_t   fmt;
    logic [15:0] k;
    logic [15:0] n;
    logic [15:0] m;
  } cmd_t;

  // Split-ring descriptor as it lies in memory
  typedef struct packed {
    logic [15:0] next;
    logic [15:0] flags;
    logic [31:0] len;
    logic [63:0] addr;
  } desc_t;

  // D buffer: rows first_row.. of D start at addr
  typedef struct packed {
    logic [63:0] addr;
    logic [15:0] first_row;
  } dbuf_t;

  // Job table entry, one per chain context, held by abx_ring
  typedef struct packed {
    qid_t                       qid;
    logic [15:0]                head;
    cmd_t                       cmd;
    logic                       status_valid;
    logic [63:0]                status_addr;
    logic [$clog2(MAX_DBUFS):0] dbuf_count;
    dbuf_t [MAX_DBUFS-1:0]      dbuf;
  } job_t;

  // Queue configuration from abx_csr
  typedef struct packed {
    logic [63:0] desc_addr;
    logic [63:0] avail_addr;
    logic [63:0] used_addr;
    logic [3:0]  size_log2;
    logic        enable;
  } q_cfg_t;

  // Registered ring configuration of the front end. The high_next fields hold
  // the upper address bits plus one, so that the low-bit carry only selects.
  typedef struct packed {
    logic [63:0] desc_addr;
    logic [63:20] desc_high_next;
    logic [63:0] avail_addr;
    logic [63:17] avail_high_next;
    logic [63:0] avail_idx_addr;
    logic [16:0] size;
    logic [15:0] size_mask;
    logic [3:0]  chain_limit;
  } ring_cfg_t;

  // Registered used-ring configuration of the completion engines
  typedef struct packed {
    logic [63:0] flags_addr;
    logic [63:0] idx_addr;
    logic [63:0] ring_addr;
    logic [63:19] ring_high_next;
    logic [15:0] size_mask;
  } cmpl_cfg_t;

  // Queue lifecycle from abx_ras
  typedef enum logic [2:0] {
    QS_DISABLED    = 3'd0,
    QS_ACTIVE      = 3'd1,
    QS_DRAINING    = 3'd2,
    QS_NEEDS_RESET = 3'd3,
    QS_RESETTING   = 3'd4
  } q_state_e;

  typedef struct packed {
    q_state_e    state;
    logic        reset_done;
    logic [7:0]  last_error;
  } q_status_t;

  // Ring and chain reads: one aligned 64-byte block
  localparam int unsigned RING_TAG_W = CTX_W + 1;
  typedef struct packed {
    logic [RING_TAG_W-1:0] tag;
    qid_t                  qid;
    logic [63:0]           addr;
  } ring_rd_req_t;

  typedef struct packed {
    logic [RING_TAG_W-1:0] tag;
    logic                  err;
    logic [511:0]          data;
  } ring_rd_rsp_t;

  // Operand and vector loads, a 2-D read into scratchpad lines
  typedef enum logic [2:0] {
    LD_A     = 3'd0,
    LD_B     = 3'd1,
    LD_BIAS  = 3'd2,
    LD_SCALE = 3'd3,
    LD_MX_A  = 3'd4,
    LD_MX_B  = 3'd5
  } ld_kind_e;

  typedef struct packed {
    logic [LD_TAG_W-1:0] tag;
    ctx_t                ctx;
    qid_t                qid;
    ld_kind_e            kind;
    logic [63:0]         addr;
    logic [35:0]         stride;
    logic [15:0]         row_bytes;
    logic [15:0]         rows;
    line_addr_t          dst;
    logic [7:0]          dst_pitch;
    logic                pair_rows;
  } ld_req_t;

  // Scratchpad requester ports, in priority order
  typedef enum logic [2:0] {
    SP_FEED_A  = 3'd0,
    SP_FEED_B  = 3'd1,
    SP_FEED_MX = 3'd2,
    SP_ACC     = 3'd3,
    SP_ACC_PRE = 3'd4,
    SP_POST    = 3'd5,
    SP_WDMA    = 3'd6,
    SP_RDMA    = 3'd7
  } sp_port_e;
  localparam int unsigned SP_PORTS = 8;

  typedef struct packed {
    logic                   we;
    logic [CW_PER_LINE-1:0] cw_en;
    line_addr_t             addr;
    line_t                  wdata;
  } sp_req_t;

  typedef struct packed {
    logic  poison;
    logic  corrected;
    line_t rdata;
  } sp_rsp_t;

  // Pass: one array tile over one K step
  typedef struct packed {
    logic [PASS_ID_W-1:0] id;
    ctx_t                 ctx;
    fmt_in_e              fmt;
    logic                 trans_a;
    logic                 trans_b;
    line_addr_t           a_base;
    line_addr_t           b_base;
    line_addr_t           mx_a_base;
    line_addr_t           mx_b_base;
    logic [SUPER_M_W-1:0] tile_m;
    logic [SUPER_N_W-1:0] tile_n;
    logic [KSTEP_W-1:0]   k_len;
    logic [ROW_W:0]       rows;
    logic [COL_W:0]       cols;
    logic [TILE_W-1:0]    tile;
    logic                 first_k;
    logic                 last_k;
    logic                 retry;
    logic [15:0]          m0;
    logic [15:0]          n0;
    logic                 vec_half;
    logic                 rb_last;
    logic                 job_last;
  } pass_t;

  // Operand chains into the array
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic                  pass_last;
    fmt_in_e               fmt;
    logic [PASS_SEQ_W-1:0] pass_seq;
    logic                  parity;
  } op_ctrl_t;

  typedef struct packed {
    op_ctrl_t        ctrl;
    logic [OP_W-1:0] data;
    logic            parity;
  } a_op_t;

  typedef struct packed {
    logic [OP_W-1:0] data;
    logic            parity;
  } b_op_t;

  typedef struct packed {
    logic [BSUM_W-1:0] sum_hi;
    logic [BSUM_W-1:0] sum_lo;
    logic              parity;
  } bsum_t;

  // Drains out of the array, one per row per cycle
  typedef struct packed {
    logic                  valid;
    logic                  pass_last;
    logic [PASS_SEQ_W-1:0] pass_seq;
    logic [CELL_ACC_W-1:0] data;
  } drain_t;

  typedef struct packed {
    logic                  valid;
    logic                  pass_last;
    logic [PASS_SEQ_W-1:0] pass_seq;
    logic [CHK_W-1:0]      data;
  } chk_t;

  typedef struct packed {
    logic                  valid;
    logic [PASS_SEQ_W-1:0] pass_seq;
  } arr_err_t;

  // MX block side channel from the feeder to the accumulator
  typedef struct packed {
    logic [ARRAY_ROWS-1:0][7:0] scale_a;
    logic [ARRAY_ROWS-1:0]      nan_a;
    logic [ARRAY_COLS-1:0][7:0] scale_b;
    logic [ARRAY_COLS-1:0]      nan_b;
    logic [PASS_SEQ_W-1:0]      pass_seq;
    logic                       pass_last;
  } mx_blk_t;

  // Finished values from the accumulator to post-processing
  typedef struct packed {
    ctx_t                        ctx;
    logic                        is_fp;
    logic [15:0]                 m;
    logic [15:0]                 n0;
    logic [POST_W:0]             count;
    logic                        vec_half;
    logic                        row_last;
    logic                        tile_last;
    logic                        job_last;
    logic [POST_LANES-1:0][31:0] data;
  } acc_out_t;

  // Row-block ready for store, from post-processing to abx_wdma
  typedef struct packed {
    ctx_t                 ctx;
    logic                 slot;
    logic [15:0]          m0;
    logic [ROW_W:0]       rows;
    logic [15:0]          n0;
    logic [SUPER_N_W-1:0] cols;
    fmt_out_e             out_fmt;
    logic                 job_last;
  } rb_t;

  // Completion writes from abx_cmpl, at most 64 bytes, byte 0 at addr
  typedef struct packed {
    logic [CW_TAG_W-1:0] tag;
    qid_t                qid;
    logic [63:0]         addr;
    logic [6:0]          nbytes;
    logic [511:0]        data;
  } cw_req_t;

  typedef struct packed {
    logic [CW_TAG_W-1:0] tag;
    logic                err;
  } cw_rsp_t;

  // Return records
  typedef struct packed {
    qid_t        qid;
    ctx_t        ctx;
    logic [15:0] head;
  } accept_t;

  typedef struct packed {
    ctx_t        ctx;
    status_e     code;
    logic [7:0]  detail;
    logic [7:0]  retries;
    logic [31:0] cycles;
    logic [63:0] fault_addr;
    logic        status_valid;
    logic [63:0] status_addr;
    logic [31:0] used_len;
  } result_t;

  // Error events into abx_ras and the error log
  typedef struct packed {
    ctx_t        ctx;
    status_e     code;
    logic [7:0]  detail;
    logic [63:0] addr;
  } job_err_t;

  typedef struct packed {
    qid_t        qid;
    logic [15:0] head;
    logic [7:0]  code;
    logic [63:0] addr;
  } err_log_t;

  // Queue events for the error log. Ring codes put the queue into needs-reset.
  typedef struct packed {
    qid_t        qid;
    logic [15:0] head;
    logic [7:0]  code;
    logic [63:0] addr;
  } q_err_t;

  // Error log codes for queue-level events, beside the status codes
  localparam logic [7:0] LOG_RING_CORRUPT = 8'h20;
  localparam logic [7:0] LOG_RING_READ_ERROR = 8'h21;
  localparam logic [7:0] LOG_RING_WRITE_ERROR = 8'h22;
  localparam logic [7:0] LOG_ENABLE_FAILED = 8'h23;
  localparam logic [7:0] LOG_REG_LOCKED = 8'h24;
  localparam logic [7:0] LOG_STRAY_RESPONSE = 8'h25;
  localparam logic [7:0] LOG_NOT_RETURNED = 8'h26;

  // Element size in bytes of an output format
  function automatic logic [2:0] out_bytes(fmt_out_e f);
    case (f)
      OUT_INT8, OUT_E4M3: return 3'd1;
      default: return 3'd4;
    endcase
  endfunction

  // Panel line of a stored row and byte offset
  function automatic line_addr_t panel_line(line_addr_t base, int unsigned pitch,
                                            int unsigned row, int unsigned byte_off);
    int unsigned line;
    line = int'(base) + row * pitch + byte_off / LINE_BYTES;
    return line_addr_t'(line);
  endfunction

endpackage
