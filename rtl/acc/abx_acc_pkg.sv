// Accumulator types

package abx_acc_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Tile buffer geometry. A slot is taken when the feeder queues its pass, about a pass
  // ahead of the array, and is held past the pass end to settle and to write back or
  // stream, so it takes three slots to keep passes back to back.
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LINE_VALS = LINE_BYTES / 4;
  localparam int unsigned ROW_LINES = PSUM_ROW_LINES;
  localparam int unsigned LINE_IDX_W = (ROW_LINES > 1) ? $clog2(ROW_LINES) : 1;
  localparam int unsigned COL_IDX_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam int unsigned ENTRY_W = 33;

  // Blocks of 32 K per pass in FP modes
  localparam int unsigned MAX_BLOCKS = (K_STEP + 31) / 32;
  localparam int unsigned BLOCK_W = $clog2(MAX_BLOCKS + 1);

  // Drained values waiting for their partial sum, per half row
  localparam int unsigned HALF_STASH_DEPTH = (HALF_COLS > 2) ? HALF_COLS : 2;

  // Fewest cycles between two drains of one cell, an MXFP4 block
  localparam int unsigned MIN_REVISIT = 16;

  // MX block records held until the last lane has drained the block. A record lives from
  // its block's start to the last drain of the last row, about 120 cycles on the server
  // build, and MXFP4 starts a block every 16 cycles.
  localparam int unsigned MX_DEPTH = 16;
  localparam int unsigned MX_PTR_W = $clog2(MX_DEPTH);

  // Cycles to wait for a late array parity report after the last drain
  localparam int unsigned ERR_SETTLE = 16;

  // FP block sums in units of 2^-18 (E4M3) and 2^-2 (MXFP4)
  localparam int unsigned E4M3_UNIT = 18;
  localparam int unsigned MXFP4_UNIT = 2;

  // Tile buffer slot index
  typedef logic [SLOT_W-1:0] slot_idx_t;

  // Slot states
  typedef enum logic [2:0] {
    SL_FREE   = 3'd0,
    SL_RUN    = 3'd1,
    SL_SETTLE = 3'd2,
    SL_WAIT   = 3'd3,
    SL_WRITE  = 3'd4,
    SL_STREAM = 3'd5,
    SL_DONE   = 3'd6,
    SL_OPEN   = 3'd7
  } slot_state_e;

  function automatic logic is_fp(fmt_in_e fmt);
    return FP_ENABLE && (fmt == FMT_E4M3 || fmt == FMT_MXFP4);
  endfunction

  // Scratchpad line of a partial-sum row segment
  function automatic line_addr_t psum_line(logic [TILE_W-1:0] tile, logic [ROW_W-1:0] row,
                                           logic [LINE_IDX_W-1:0] line);
    return line_addr_t'(PSUM_BASE + int'(tile) * PSUM_TILE_LINES + int'(row) * PSUM_ROW_LINES +
                        int'(line));
  endfunction

  function automatic slot_idx_t slot_after(slot_idx_t slot);
    return (slot == slot_idx_t'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // What a lane needs to know about the pass in a slot
  typedef struct packed {
    logic                  active;
    logic                  skipped;
    logic [PASS_SEQ_W-1:0] seq;
    logic                  is_fp;
    logic                  mxfp4;
    logic [BLOCK_W-1:0]    blocks;
  } lane_slot_t;

  // What a slot keeps of its pass
  typedef struct packed {
    logic [PASS_ID_W-1:0] id;
    ctx_t                 ctx;
    fmt_in_e              fmt;
    logic [SUPER_M_W-1:0] tile_m;
    logic [SUPER_N_W-1:0] tile_n;
    logic [KSTEP_W-1:0]   k_len;
    logic [ROW_W:0]       rows;
    logic [COL_W:0]       cols;
    logic [TILE_W-1:0]    tile;
    logic                 last_k;
    logic                 retry;
    logic [15:0]          m0;
    logic [15:0]          n0;
    logic                 vec_half;
    logic                 job_last;
  } slot_pass_t;

  // Column scale travelling down the lanes beside the drains
  typedef struct packed {
    logic                 valid;
    logic [COL_IDX_W-1:0] col;
    logic [7:0]           scale;
    logic                 nan;
  } col_scale_t;

  // Row scale of one queued MX block for one lane
  typedef struct packed {
    logic                  valid;
    logic [7:0]            scale;
    logic                  nan;
    logic [PASS_SEQ_W-1:0] seq;
    logic                  pass_last;
  } row_scale_t;

  // Tile buffer entry: parity over the value, then the value
  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t make_entry(logic [31:0] value);
    return {^value, value};
  endfunction

  function automatic logic entry_bad(entry_t entry);
    return ^entry;
  endfunction

endpackage
