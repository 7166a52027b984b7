// Tile sequencer operand loader

module abx_seq_load
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_seq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  ctx_t                   i_start_ctx,
    input  job_t    [ NUM_CTX-1:0] i_job,
    input  logic    [ NUM_CTX-1:0] i_ctx_abort,
    output logic                   o_busy,
    output logic                   o_waiting,
    output ctx_t                   o_ctx,
    input  logic    [  HALVES-1:0] i_half_free,
    input  logic    [  HALVES-1:0] i_vec_free,
    output logic                   o_claim_valid,
    output logic                   o_claim_half,
    output logic                   o_claim_vec,
    output step_t                  o_claim_step,
    output logic                   o_unhold_valid,
    output logic                   o_unhold_vec,
    output logic                   o_ld_all_valid,
    output logic                   o_ld_all_half,
    output logic                   o_commit_valid,
    output logic    [LD_TAG_W-1:0] o_commit_tag,
    output logic                   o_ld_valid,
    input  logic                   i_ld_ready,
    output ld_req_t                o_ld
);

  localparam int unsigned GENS = 4;
  localparam int unsigned GEN_A = 0;
  localparam int unsigned GEN_B = 1;
  localparam int unsigned GEN_MX_A = 2;
  localparam int unsigned GEN_MX_B = 3;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned STEP_W = 48;
  localparam int unsigned OFFSET_W = 18;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned MUL_CNT_W = $clog2(MUL_W);
  localparam int unsigned KSTEP_BLOCKS = K_STEP / 32;
  localparam int unsigned TODO_W = 6;
  localparam int unsigned SUPER_M_SHIFT = $clog2(SUPER_M);
  localparam int unsigned SUPER_N_SHIFT = $clog2(SUPER_N);
  localparam int unsigned K_STEP_SHIFT = $clog2(K_STEP);
  localparam int unsigned BLOCKS_SHIFT = $clog2(KSTEP_BLOCKS);

  typedef enum logic [3:0] {
    LS_IDLE,
    LS_FETCH,
    LS_MUL,
    LS_BASE_LO,
    LS_BASE_HI,
    LS_CLAIM,
    LS_REQ,
    LS_ADV_LO,
    LS_ADV_HI
  } load_state_e;

  // Loop advance, innermost first
  typedef enum logic [1:0] {
    EV_K,
    EV_N,
    EV_M
  } advance_e;

  // How an address walker follows the loop
  typedef enum logic [1:0] {
    WALK_M,
    WALK_N,
    WALK_K
  } walk_e;

  load_state_e                 state_r;
  load_state_e                 state_nxt;

  // The job table also carries fields for the ring, store and completion units
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                        job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        abort_now;

  // Job fields
  ctx_t                        ctx_r;
  qid_t                        qid_r;
  fmt_in_e                     fmt_r;
  logic                        trans_a_r;
  logic                        trans_b_r;
  logic                        four_r;
  logic                        mx_r;
  logic                        bias_en_r;
  logic                        scale_en_r;
  logic        [         15:0] n_r;
  logic        [         15:0] k_r;
  logic        [   WORD_W-1:0] lda_r;
  logic        [   WORD_W-1:0] ldb_r;
  logic        [   WORD_W-1:0] mx_pitch_a_r;
  logic        [   WORD_W-1:0] mx_pitch_b_r;
  logic        [   ADDR_W-1:0] bias_addr_r;
  logic        [   ADDR_W-1:0] scale_addr_r;

  // Address walkers
  logic        [   ADDR_W-1:0] base_r       [GENS];
  logic        [   ADDR_W-1:0] walk_r       [GENS];
  logic        [   STEP_W-1:0] step_r       [GENS];
  walk_e                       walk_mode    [GENS];
  logic        [     GENS-1:0] carry_r;
  advance_e                    advance;
  advance_e                    advance_r;

  // Scale matrix bases, accumulated in carry-save form
  logic        [   STEP_W-1:0] mul_ld_r     [   2];
  logic        [    MUL_W-1:0] mul_rows_r   [   2];
  logic        [MUL_CNT_W-1:0] mul_cnt_r;

  // Loop position
  logic        [         15:0] m0_r;
  logic        [         15:0] n0_r;
  logic        [         15:0] k0_r;
  logic        [         15:0] m_left_r;
  logic        [         15:0] n_left_r;
  logic        [         15:0] k_left_r;
  logic        [SUPER_M_W-1:0] st_rows;
  logic        [SUPER_N_W-1:0] st_cols;
  logic        [  KSTEP_W-1:0] k_len;
  logic        [  KSTEP_W-1:0] kb_len;
  logic                        first_k;
  logic                        last_k;
  logic                        last_n;
  logic                        last_m;
  logic                        job_end;

  // Buffers and request list
  logic                        half_r;
  logic                        cur_half_r;
  logic                        vec_next_r;
  logic                        vec_cur_r;
  logic                        vec_held_r;
  logic                        open_r;
  logic        [   TODO_W-1:0] todo_r;
  logic        [   TODO_W-1:0] todo_claim;
  logic                        vec_en;
  logic                        need_vec;
  logic                        can_claim;
  logic                        claim;
  step_t                       claim_step;

  // Request output
  ld_kind_e                    req_kind;
  logic        [   TODO_W-1:0] req_bit;
  ld_req_t                     req;
  logic                        out_free;
  logic                        commit;
  logic                        last_req;
  logic                        ld_valid_r;
  ld_req_t                     ld_r;

  assign job = i_job[ctx_r];
  assign abort_now = (state_r != LS_IDLE) && i_ctx_abort[ctx_r];

  // Add a short offset to an address with a carry-select upper half
  function automatic logic [ADDR_W-1:0] add_offset(logic [ADDR_W-1:0] base,
                                                   logic [OFFSET_W-1:0] offset);
    logic [OFFSET_W:0] low;
    logic [ADDR_W-OFFSET_W-1:0] high_inc;
    low = {1'b0, base[OFFSET_W-1:0]} + {1'b0, offset};
    high_inc = base[ADDR_W-1:OFFSET_W] + 1'b1;
    return {low[OFFSET_W] ? high_inc : base[ADDR_W-1:OFFSET_W], low[OFFSET_W-1:0]};
  endfunction

  // Bytes of a count of elements, two a byte in four-bit formats
  function automatic logic [15:0] elem_bytes(logic four, logic [15:0] count);
    return four ? (count + 16'd1) >> 1 : count;
  endfunction

  // Byte offset of an even element offset
  function automatic logic [OFFSET_W-1:0] elem_offset(logic four, logic [15:0] offset);
    return four ? OFFSET_W'(offset >> 1) : OFFSET_W'(offset);
  endfunction

  // Walker moves on a loop advance
  function automatic logic walks(walk_e mode, advance_e step);
    return (mode == WALK_M && step == EV_M) || (mode == WALK_N && step == EV_N) ||
        (mode == WALK_K && step == EV_K);
  endfunction

  function automatic logic rewinds(walk_e mode, advance_e step);
    return (mode == WALK_N && step == EV_M) || (mode == WALK_K && step != EV_K);
  endfunction

  // Walker modes follow the stored orientation
  assign walk_mode[GEN_A] = trans_a_r ? WALK_K : WALK_M;
  assign walk_mode[GEN_MX_A] = trans_a_r ? WALK_K : WALK_M;
  assign walk_mode[GEN_B] = trans_b_r ? WALK_N : WALK_K;
  assign walk_mode[GEN_MX_B] = trans_b_r ? WALK_N : WALK_K;

  // Size the current K step and super-tile
  assign st_rows = (m_left_r >= 16'(SUPER_M)) ? SUPER_M_W'(SUPER_M) : m_left_r[SUPER_M_W-1:0];
  assign st_cols = (n_left_r >= 16'(SUPER_N)) ? SUPER_N_W'(SUPER_N) : n_left_r[SUPER_N_W-1:0];
  assign k_len = (k_left_r >= 16'(K_STEP)) ? KSTEP_W'(K_STEP) : k_left_r[KSTEP_W-1:0];
  assign kb_len = (k_len + KSTEP_W'(31)) >> 5;
  assign first_k = (k0_r == '0);
  assign last_k = (k_left_r <= 16'(K_STEP));
  assign last_n = (n_left_r <= 16'(SUPER_N));
  assign last_m = (m_left_r <= 16'(SUPER_M));
  assign job_end = last_k && last_n && last_m;
  assign advance = !last_k ? EV_K : (!last_n ? EV_N : EV_M);

  // Claim a panel half, and a vector half at a super-tile start
  assign vec_en = bias_en_r || scale_en_r;
  assign need_vec = vec_en && first_k;
  assign can_claim = i_half_free[half_r] && (!need_vec || i_vec_free[vec_next_r]);
  assign claim = (state_r == LS_CLAIM) && can_claim && !abort_now;

  always_comb begin
    claim_step = '0;
    claim_step.ctx = ctx_r;
    claim_step.fmt = fmt_r;
    claim_step.trans_a = trans_a_r;
    claim_step.trans_b = trans_b_r;
    claim_step.m0 = m0_r;
    claim_step.n0 = n0_r;
    claim_step.rows = st_rows;
    claim_step.cols = st_cols;
    claim_step.tm_last = TM_W'((st_rows - 1'b1) >> ROWS_SHIFT);
    claim_step.tn_last = TN_W'((st_cols - 1'b1) >> COLS_SHIFT);
    claim_step.k_len = k_len;
    claim_step.first_k = first_k;
    claim_step.last_k = last_k;
    claim_step.vec_en = vec_en;
    claim_step.vec_idx = need_vec ? vec_next_r : vec_cur_r;
    claim_step.job_last = last_m && last_n;
  end

  // List the requests of the K step
  always_comb begin
    todo_claim = '0;
    todo_claim[LD_A] = 1'b1;
    todo_claim[LD_B] = 1'b1;
    todo_claim[LD_BIAS] = need_vec && bias_en_r;
    todo_claim[LD_SCALE] = need_vec && scale_en_r;
    todo_claim[LD_MX_A] = mx_r;
    todo_claim[LD_MX_B] = mx_r;
  end

  // Pick the lowest pending request kind
  always_comb begin
    req_kind = LD_A;
    req_bit  = '0;
    for (int kind = TODO_W - 1; kind >= 0; kind--) begin
      if (todo_r[kind]) begin
        req_kind = ld_kind_e'(kind);
        req_bit  = TODO_W'(1) << kind;
      end
    end
  end

  // Form the request
  always_comb begin
    logic [15:0] k0_bytes;
    logic [15:0] kb0;
    req = '0;
    k0_bytes = 16'(elem_offset(four_r, k0_r));
    kb0 = k0_r >> 5;
    req.ctx = ctx_r;
    req.qid = qid_r;
    req.kind = req_kind;
    req.tag = ld_tag(is_vec_kind(req_kind) ? vec_cur_r : cur_half_r, req_kind);
    case (req_kind)
      LD_A: begin
        req.stride = 36'(lda_r);
        if (trans_a_r) begin
          req.addr = add_offset(walk_r[GEN_A], elem_offset(four_r, m0_r));
          req.row_bytes = elem_bytes(four_r, 16'(st_rows));
          req.rows = 16'(k_len);
          req.dst_pitch = 8'(A_PITCH_T);
          // Four-bit rows along K are stored in pairs, one per half line
          req.pair_rows = four_r;
        end else begin
          req.addr = add_offset(walk_r[GEN_A], OFFSET_W'(k0_bytes));
          req.row_bytes = elem_bytes(four_r, 16'(k_len));
          req.rows = 16'(st_rows);
          req.dst_pitch = 8'(A_PITCH_NT);
        end
        req.dst = cur_half_r ? line_addr_t'(A_BASE + PANEL_A_LINES) : line_addr_t'(A_BASE);
      end
      LD_B: begin
        req.stride = 36'(ldb_r);
        if (trans_b_r) begin
          req.addr = add_offset(walk_r[GEN_B], OFFSET_W'(k0_bytes));
          req.row_bytes = elem_bytes(four_r, 16'(k_len));
          req.rows = 16'(st_cols);
          req.dst_pitch = 8'(B_PITCH_T);
        end else begin
          req.addr = add_offset(walk_r[GEN_B], elem_offset(four_r, n0_r));
          req.row_bytes = elem_bytes(four_r, 16'(st_cols));
          req.rows = 16'(k_len);
          req.dst_pitch = 8'(B_PITCH_NT);
          req.pair_rows = four_r;
        end
        req.dst = cur_half_r ? line_addr_t'(B_BASE + PANEL_B_LINES) : line_addr_t'(B_BASE);
      end
      LD_MX_A: begin
        if (trans_a_r) begin
          req.addr = add_offset(walk_r[GEN_MX_A], OFFSET_W'(m0_r));
          req.stride = 36'(mx_pitch_a_r);
          req.row_bytes = 16'(st_rows);
          req.rows = 16'(kb_len);
          req.dst_pitch = 8'(MX_PITCH_A_T);
        end else begin
          req.addr = add_offset(walk_r[GEN_MX_A], OFFSET_W'(kb0));
          req.stride = 36'(mx_pitch_a_r);
          req.row_bytes = 16'(kb_len);
          req.rows = 16'(st_rows);
          req.dst_pitch = 8'(MX_PITCH_NT);
        end
        req.dst = cur_half_r ? line_addr_t'(MX_BASE + MX_HALF_LINES) : line_addr_t'(MX_BASE);
      end
      LD_MX_B: begin
        if (trans_b_r) begin
          req.addr = add_offset(walk_r[GEN_MX_B], OFFSET_W'(kb0));
          req.stride = 36'(mx_pitch_b_r);
          req.row_bytes = 16'(kb_len);
          req.rows = 16'(st_cols);
          req.dst_pitch = 8'(MX_PITCH_NT);
        end else begin
          req.addr = add_offset(walk_r[GEN_MX_B], OFFSET_W'(n0_r));
          req.stride = 36'(mx_pitch_b_r);
          req.row_bytes = 16'(st_cols);
          req.rows = 16'(kb_len);
          req.dst_pitch = 8'(MX_PITCH_B_T);
        end
        req.dst = cur_half_r ? line_addr_t'(MX_BASE + MX_HALF_LINES + MX_A_LINES) :
            line_addr_t'(MX_BASE + MX_A_LINES);
      end
      default: begin
        // Bias and scale rows of the super-tile, FP32 per column
        req.addr = add_offset((req_kind == LD_SCALE) ? scale_addr_r : bias_addr_r,
                              OFFSET_W'({n0_r, 2'b00}));
        req.row_bytes = 16'({st_cols, 2'b00});
        req.rows = 16'd1;
        req.dst = line_addr_t'(VEC_BASE + 2 * VEC_LINES * int'(vec_cur_r) +
                               ((req_kind == LD_SCALE) ? VEC_LINES : 0));
      end
    endcase
  end

  // Commit requests into the output register
  assign out_free = !ld_valid_r || i_ld_ready;
  assign commit   = (state_r == LS_REQ) && out_free && !abort_now;
  assign last_req = (todo_r == req_bit);

  // Step the loader
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LS_IDLE:    if (i_start) state_nxt = LS_FETCH;
      LS_FETCH:   state_nxt = (FP_ENABLE && job.cmd.fmt.in_fmt == FMT_MXFP4) ? LS_MUL : LS_CLAIM;
      LS_MUL:     if (mul_cnt_r == MUL_CNT_W'(MUL_W - 1)) state_nxt = LS_BASE_LO;
      LS_BASE_LO: state_nxt = LS_BASE_HI;
      LS_BASE_HI: state_nxt = LS_CLAIM;
      LS_CLAIM:   if (claim) state_nxt = LS_REQ;
      LS_REQ:     if (commit && last_req) state_nxt = job_end ? LS_IDLE : LS_ADV_LO;
      LS_ADV_LO:  state_nxt = LS_ADV_HI;
      LS_ADV_HI:  state_nxt = LS_CLAIM;
      default:    state_nxt = LS_IDLE;
    endcase
    if (abort_now) begin
      state_nxt = LS_IDLE;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_IDLE;
      half_r <= 1'b0;
      cur_half_r <= 1'b0;
      vec_next_r <= 1'b0;
      vec_cur_r <= 1'b0;
      vec_held_r <= 1'b0;
      open_r <= 1'b0;
      todo_r <= '0;
      ld_valid_r <= 1'b0;
      ctx_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == LS_IDLE && i_start) begin
        ctx_r <= i_start_ctx;
      end
      if (claim) begin
        cur_half_r <= half_r;
        half_r <= !half_r;
        open_r <= 1'b1;
        todo_r <= todo_claim;
        if (need_vec) begin
          vec_cur_r  <= vec_next_r;
          vec_next_r <= !vec_next_r;
        end
        vec_held_r <= vec_en && !last_k;
      end
      if (commit) begin
        todo_r <= todo_r & ~req_bit;
        if (last_req) begin
          open_r <= 1'b0;
        end
      end
      if (abort_now) begin
        open_r <= 1'b0;
        vec_held_r <= 1'b0;
        todo_r <= '0;
      end
      if (commit) begin
        ld_valid_r <= 1'b1;
      end else if (i_ld_ready) begin
        ld_valid_r <= 1'b0;
      end
    end
  end

  // Request payload
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_r <= '0;
    end else if (commit) begin
      ld_r <= req;
    end
  end

  // Capture the job
  always_ff @(posedge i_clk) begin
    if (state_r == LS_FETCH) begin
      logic four;
      logic [WORD_W-1:0] lda_bytes;
      logic [WORD_W-1:0] ldb_bytes;
      logic [WORD_W-1:0] pitch_a;
      logic [WORD_W-1:0] pitch_b;
      four = (job.cmd.fmt.in_fmt == FMT_INT4) || (job.cmd.fmt.in_fmt == FMT_MXFP4);
      lda_bytes = four ? job.cmd.lda >> 1 : job.cmd.lda;
      ldb_bytes = four ? job.cmd.ldb >> 1 : job.cmd.ldb;

      // Scale rows along K are ceil(ld / 32) bytes apart, rows across K ld bytes
      pitch_a = job.cmd.fmt.trans_a ? job.cmd.lda : WORD_W'((33'(job.cmd.lda) + 33'd31) >> 5);
      pitch_b = job.cmd.fmt.trans_b ? WORD_W'((33'(job.cmd.ldb) + 33'd31) >> 5) : job.cmd.ldb;
      qid_r <= job.qid;
      fmt_r <= job.cmd.fmt.in_fmt;
      trans_a_r <= job.cmd.fmt.trans_a;
      trans_b_r <= job.cmd.fmt.trans_b;
      four_r <= four;
      mx_r <= FP_ENABLE && (job.cmd.fmt.in_fmt == FMT_MXFP4);
      bias_en_r <= job.cmd.fmt.bias_en;
      scale_en_r <= job.cmd.fmt.scale_en;
      n_r <= job.cmd.n;
      k_r <= job.cmd.k;
      lda_r <= lda_bytes;
      ldb_r <= ldb_bytes;
      mx_pitch_a_r <= pitch_a;
      mx_pitch_b_r <= pitch_b;
      bias_addr_r <= job.cmd.bias_addr;
      scale_addr_r <= job.cmd.scale_addr;
      step_r[GEN_A] <= job.cmd.fmt.trans_a ? STEP_W'(lda_bytes) << K_STEP_SHIFT :
          STEP_W'(lda_bytes) << SUPER_M_SHIFT;
      step_r[GEN_B] <= job.cmd.fmt.trans_b ? STEP_W'(ldb_bytes) << SUPER_N_SHIFT :
          STEP_W'(ldb_bytes) << K_STEP_SHIFT;
      step_r[GEN_MX_A] <= job.cmd.fmt.trans_a ? STEP_W'(pitch_a) << BLOCKS_SHIFT :
          STEP_W'(pitch_a) << SUPER_M_SHIFT;
      step_r[GEN_MX_B] <= job.cmd.fmt.trans_b ? STEP_W'(pitch_b) << SUPER_N_SHIFT :
          STEP_W'(pitch_b) << BLOCKS_SHIFT;
      mul_rows_r[0] <= job.cmd.fmt.trans_a ? job.cmd.k : job.cmd.m;
      mul_rows_r[1] <= job.cmd.fmt.trans_b ? job.cmd.n : job.cmd.k;
      mul_ld_r[0] <= STEP_W'(lda_bytes);
      mul_ld_r[1] <= STEP_W'(ldb_bytes);
      mul_cnt_r <= '0;
    end else if (state_r == LS_MUL) begin
      mul_rows_r[0] <= mul_rows_r[0] >> 1;
      mul_rows_r[1] <= mul_rows_r[1] >> 1;
      mul_ld_r[0] <= mul_ld_r[0] << 1;
      mul_ld_r[1] <= mul_ld_r[1] << 1;
      mul_cnt_r <= mul_cnt_r + 1'b1;
    end
  end

  // Walk the loop nest
  always_ff @(posedge i_clk) begin
    if (state_r == LS_FETCH) begin
      m0_r <= '0;
      n0_r <= '0;
      k0_r <= '0;
      m_left_r <= job.cmd.m;
      n_left_r <= job.cmd.n;
      k_left_r <= job.cmd.k;
    end else if (state_r == LS_ADV_LO) begin
      case (advance)
        EV_K: begin
          k0_r <= k0_r + 16'(K_STEP);
          k_left_r <= k_left_r - 16'(K_STEP);
        end
        EV_N: begin
          k0_r <= '0;
          k_left_r <= k_r;
          n0_r <= n0_r + 16'(SUPER_N);
          n_left_r <= n_left_r - 16'(SUPER_N);
        end
        default: begin
          k0_r <= '0;
          k_left_r <= k_r;
          n0_r <= '0;
          n_left_r <= n_r;
          m0_r <= m0_r + 16'(SUPER_M);
          m_left_r <= m_left_r - 16'(SUPER_M);
        end
      endcase
    end
  end

  // Step the address walkers, low word then high word
  always_ff @(posedge i_clk) begin
    if (state_r == LS_ADV_LO) begin
      advance_r <= advance;
    end
    for (int gen = 0; gen < GENS; gen++) begin
      logic [WORD_W:0] low;
      low = {1'b0, walk_r[gen][WORD_W-1:0]} + {1'b0, step_r[gen][WORD_W-1:0]};
      if (state_r == LS_FETCH) begin
        base_r[gen] <= (gen == GEN_A || gen == GEN_MX_A) ? job.cmd.a_addr : job.cmd.b_addr;
        if (gen == GEN_A) begin
          walk_r[gen] <= job.cmd.a_addr;
        end else if (gen == GEN_B) begin
          walk_r[gen] <= job.cmd.b_addr;
        end else begin
          walk_r[gen] <= '0;
        end
      end else if (state_r == LS_MUL && (gen == GEN_MX_A || gen == GEN_MX_B)) begin
        // Add one partial product with a carry-save stage, base_r holding the sum bits and
        // walk_r the carries, so no cycle has a wide carry chain
        logic [ADDR_W-1:0] partial;
        partial = mul_rows_r[(gen == GEN_MX_A) ? 0 : 1][0] ?
            ADDR_W'(mul_ld_r[(gen == GEN_MX_A) ? 0 : 1]) : '0;
        base_r[gen] <= base_r[gen] ^ walk_r[gen] ^ partial;
        walk_r[gen] <= ((base_r[gen] & walk_r[gen]) | (base_r[gen] & partial) |
                        (walk_r[gen] & partial)) << 1;
      end else if (state_r == LS_BASE_LO && (gen == GEN_MX_A || gen == GEN_MX_B)) begin
        logic [WORD_W:0] sum;
        sum = {1'b0, base_r[gen][WORD_W-1:0]} + {1'b0, walk_r[gen][WORD_W-1:0]};
        base_r[gen][WORD_W-1:0] <= sum[WORD_W-1:0];
        walk_r[gen][WORD_W-1:0] <= sum[WORD_W-1:0];
        carry_r[gen] <= sum[WORD_W];
      end else if (state_r == LS_BASE_HI && (gen == GEN_MX_A || gen == GEN_MX_B)) begin
        logic [WORD_W-1:0] sum;
        sum = base_r[gen][ADDR_W-1:WORD_W] + walk_r[gen][ADDR_W-1:WORD_W] + WORD_W'(carry_r[gen]);
        base_r[gen][ADDR_W-1:WORD_W] <= sum;
        walk_r[gen][ADDR_W-1:WORD_W] <= sum;
      end else if (state_r == LS_ADV_LO) begin
        carry_r[gen] <= 1'b0;
        if (walks(walk_mode[gen], advance)) begin
          walk_r[gen][WORD_W-1:0] <= low[WORD_W-1:0];
          carry_r[gen] <= low[WORD_W];
        end
      end else if (state_r == LS_ADV_HI) begin
        if (rewinds(walk_mode[gen], advance_r)) begin
          walk_r[gen] <= base_r[gen];
        end else if (walks(walk_mode[gen], advance_r)) begin
          walk_r[gen][ADDR_W-1:WORD_W] <= walk_r[gen][ADDR_W-1:WORD_W] +
              WORD_W'(step_r[gen][STEP_W-1:WORD_W]) + WORD_W'(carry_r[gen]);
        end
      end
    end
  end

  // Scoreboard events
  assign o_busy = (state_r != LS_IDLE);
  assign o_waiting = (state_r == LS_CLAIM) && !can_claim;
  assign o_ctx = ctx_r;
  assign o_claim_valid = claim;
  assign o_claim_half = half_r;
  assign o_claim_vec = need_vec;
  assign o_claim_step = claim_step;
  assign o_unhold_valid = (claim && vec_en && last_k) || (abort_now && vec_held_r);
  assign o_unhold_vec = claim ? claim_step.vec_idx : vec_cur_r;
  assign o_ld_all_valid = (commit && last_req) || (abort_now && open_r);
  assign o_ld_all_half = cur_half_r;
  assign o_commit_valid = commit;
  assign o_commit_tag = req.tag;
  assign o_ld_valid = ld_valid_r;
  assign o_ld = ld_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Request handshake holds
  assert property (o_ld_valid && !i_ld_ready |=> o_ld_valid && $stable(o_ld));

  // Claims and requests follow the state
  assert property (claim |-> i_half_free[half_r]);
  assert property (commit |-> todo_r != '0);
  assert property (state_r == LS_REQ |-> open_r || abort_now);

  // A step's rows fit its panel
  assert property (commit && req_kind == LD_A && !trans_a_r |->
                   req.row_bytes <= 16'(A_PITCH_NT * LINE_BYTES));
  assert property (commit && req_kind == LD_B && trans_b_r |->
                   req.row_bytes <= 16'(B_PITCH_T * LINE_BYTES));
`endif

endmodule
