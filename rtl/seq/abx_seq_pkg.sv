// Tile sequencer types

package abx_seq_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned TM_W = $clog2(TILES_M);
  localparam int unsigned TN_W = $clog2(TILES_N);
  localparam int unsigned ROWS_SHIFT = $clog2(ARRAY_ROWS);
  localparam int unsigned COLS_SHIFT = $clog2(ARRAY_COLS);
  localparam int unsigned PASS_IDS = 2 ** PASS_ID_W;
  localparam int unsigned PASS_CNT_W = PASS_ID_W + 1;
  localparam int unsigned PANEL_KINDS = 4;
  localparam int unsigned VEC_KINDS = 2;
  localparam int unsigned KIND_W = $bits(ld_kind_e);
  localparam int unsigned BAND_W = 2;

  // One K step of one super-tile, held with its panel half
  typedef struct packed {
    ctx_t                 ctx;
    fmt_in_e              fmt;
    logic                 trans_a;
    logic                 trans_b;
    logic [15:0]          m0;
    logic [15:0]          n0;
    logic [SUPER_M_W-1:0] rows;
    logic [SUPER_N_W-1:0] cols;
    logic [TM_W-1:0]      tm_last;
    logic [TN_W-1:0]      tn_last;
    logic [KSTEP_W-1:0]   k_len;
    logic                 first_k;
    logic                 last_k;
    logic                 vec_en;
    logic                 vec_idx;
    logic                 job_last;
  } step_t;

  // Load tags carry the buffer index above the kind
  function automatic logic [LD_TAG_W-1:0] ld_tag(logic idx, ld_kind_e kind);
    return LD_TAG_W'({idx, kind});
  endfunction

  function automatic logic tag_idx(logic [KIND_W:0] tag);
    return tag[KIND_W];
  endfunction

  function automatic ld_kind_e tag_kind(logic [KIND_W-1:0] tag);
    return ld_kind_e'(tag);
  endfunction

  // Panel kinds map to bits 0..3, vector kinds to bits 0..1
  function automatic logic is_vec_kind(ld_kind_e kind);
    return kind == LD_BIAS || kind == LD_SCALE;
  endfunction

  function automatic logic [PANEL_KINDS-1:0] panel_bit(ld_kind_e kind);
    case (kind)
      LD_A:    return PANEL_KINDS'(1);
      LD_B:    return PANEL_KINDS'(2);
      LD_MX_A: return PANEL_KINDS'(4);
      LD_MX_B: return PANEL_KINDS'(8);
      default: return '0;
    endcase
  endfunction

  function automatic logic [VEC_KINDS-1:0] vec_bit(ld_kind_e kind);
    case (kind)
      LD_BIAS:  return VEC_KINDS'(1);
      LD_SCALE: return VEC_KINDS'(2);
      default:  return '0;
    endcase
  endfunction

endpackage
