// Feeder types and pass geometry

package abx_feed_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Pass table
  localparam int unsigned PASS_SLOTS = 4;
  localparam int unsigned PASS_IDX_W = $clog2(PASS_SLOTS);
  localparam int unsigned PASS_PTR_W = PASS_IDX_W + 1;

  // A chunk is one line of every stored row: LINE_BYTES slots
  localparam int unsigned SLOT_W = $clog2(LINE_BYTES);
  localparam int unsigned CHUNKS = (K_STEP + LINE_BYTES - 1) / LINE_BYTES;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  // MX blocks of 32 elements in a K step
  localparam int unsigned BLOCK_ELEMS = 32;
  localparam int unsigned BLOCKS = K_STEP / BLOCK_ELEMS;
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  // Line request destination: lane, slot or block
  localparam int unsigned LANES_MAX = (ARRAY_ROWS > ARRAY_COLS) ? ARRAY_ROWS : ARRAY_COLS;
  localparam int unsigned DEST_MAX = (LANES_MAX > LINE_BYTES) ? LANES_MAX : LINE_BYTES;
  localparam int unsigned DEST_W = $clog2(DEST_MAX);

  // Tile offset and lane count of either operand
  localparam int unsigned OFFSET_W = (SUPER_M_W > SUPER_N_W) ? SUPER_M_W : SUPER_N_W;
  localparam int unsigned LANE_COUNT_W = $clog2(LANES_MAX) + 1;

  // Element count in a chunk, pairs count twice
  localparam int unsigned CHUNK_ELEMS_W = SLOT_W + 2;

  // Drains of one cell are at least this many cycles apart, and MXFP4 block
  // ends at least MX_SPAN, which fills a half row's drain tree
  localparam int unsigned MIN_SPAN = 32;
  localparam int unsigned MX_SPAN = 16;
  localparam int unsigned SPAN_W = $clog2(MIN_SPAN + 1);

  // Requests a port holds, so that it can send the younger one first
  localparam int unsigned REQ_SLOTS = 2;

  // Responses held per scratchpad port, enough to cover the read latency
  // and a chunk switch
  localparam int unsigned RSP_DEPTH = FEED_RSP_DEPTH;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);

  // B row sum pipeline, a decode stage and one stage per adder level
  localparam int unsigned BSUM_LAT = $clog2(ARRAY_COLS) + 1;

  // E8M0 1.0, used where no scale applies
  localparam logic [7:0] SCALE_ONE = 8'd127;

  // Check bits of a request tag
  localparam int unsigned OP_CHECK_W = abx_secded_pkg::CHECK_W;

  // Operand sides of a scale line
  localparam logic SIDE_A = 1'b0;
  localparam logic SIDE_B = 1'b1;

  // Line requests in flight
  typedef enum logic [1:0] {
    OP_ELEM  = 2'd0,
    OP_SCALE = 2'd1,
    OP_END   = 2'd2
  } op_kind_e;

  typedef struct packed {
    logic [PASS_IDX_W-1:0] tidx;
    op_kind_e              kind;
    logic [DEST_W-1:0]     dest;
    logic [CHUNK_W-1:0]    chunk;
    logic                  last;
    logic                  pass_end;
    logic                  side;
  } op_t;

  typedef struct packed {
    op_t                   op;
    logic [OP_CHECK_W-1:0] op_check;
    logic                  poison;
    logic [LINE_BYTES-1:0] parity;
    line_t                 data;
  } rsp_t;

  // Pass entry: the operand fields of a pass
  typedef struct packed {
    logic [PASS_SEQ_W-1:0] seq;
    ctx_t                  ctx;
    fmt_in_e               fmt;
    logic                  trans_a;
    logic                  trans_b;
    line_addr_t            a_base;
    line_addr_t            b_base;
    line_addr_t            mx_a_base;
    line_addr_t            mx_b_base;
    logic [SUPER_M_W-1:0]  tile_m;
    logic [SUPER_N_W-1:0]  tile_n;
    logic [KSTEP_W-1:0]    k_len;
    logic [ROW_W:0]        rows;
    logic [COL_W:0]        cols;
  } entry_t;

  // One operand's view of a pass for the line requests
  typedef struct packed {
    logic                    kill;
    fmt_in_e                 fmt;
    logic                    buffered;
    logic [KSTEP_W-1:0]      k_len;
    logic [LANE_COUNT_W-1:0] count;
    logic [OFFSET_W-1:0]     tile;
    line_addr_t              base;
    line_addr_t              mx_base;
  } gen_view_t;

  // The same for the transpose buffer, with the tile's byte offsets in
  // a line of elements and in a line of scales
  typedef struct packed {
    logic                    kill;
    fmt_in_e                 fmt;
    logic                    buffered;
    logic [KSTEP_W-1:0]      k_len;
    logic [LANE_COUNT_W-1:0] count;
    logic [SLOT_W-1:0]       elem_offset;
    logic [SLOT_W-1:0]       scale_offset;
  } fill_view_t;

  function automatic logic is_pair(input fmt_in_e fmt);
    return fmt == FMT_INT4 || fmt == FMT_MXFP4;
  endfunction

  function automatic logic is_fp(input fmt_in_e fmt);
    return fmt == FMT_E4M3 || fmt == FMT_MXFP4;
  endfunction

  // Slots of a pass; FP passes are padded to whole blocks
  function automatic logic [KSTEP_W-1:0] pass_slots(input fmt_in_e fmt,
                                                    input logic [KSTEP_W-1:0] k_len);
    logic [KSTEP_W:0] elems;
    elems = {1'b0, k_len};
    if (is_fp(fmt)) begin
      elems = (elems + (KSTEP_W + 1)'(BLOCK_ELEMS - 1)) & ~(KSTEP_W + 1)'(BLOCK_ELEMS - 1);
    end
    if (is_pair(fmt)) begin
      elems = (elems + 1'b1) >> 1;
    end
    return KSTEP_W'(elems);
  endfunction

  // Index of the last chunk of a pass
  function automatic logic [CHUNK_W-1:0] last_chunk(input fmt_in_e fmt,
                                                    input logic [KSTEP_W-1:0] k_len);
    return CHUNK_W'((pass_slots(fmt, k_len) - 1'b1) >> SLOT_W);
  endfunction

  // Elements below K in a chunk
  function automatic logic [CHUNK_ELEMS_W-1:0] chunk_elems(
      input fmt_in_e fmt, input logic [KSTEP_W-1:0] k_len, input logic [CHUNK_W-1:0] chunk);
    logic [KSTEP_W:0] start;
    logic [KSTEP_W:0] left;
    logic [KSTEP_W:0] size;
    size  = is_pair(fmt) ? (KSTEP_W + 1)'(2 * LINE_BYTES) : (KSTEP_W + 1)'(LINE_BYTES);
    start = (KSTEP_W + 1)'(chunk) * size;
    left  = ({1'b0, k_len} > start) ? {1'b0, k_len} - start : '0;
    return CHUNK_ELEMS_W'((left > size) ? size : left);
  endfunction

endpackage
