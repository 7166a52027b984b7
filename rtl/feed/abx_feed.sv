// Operand feeder

module abx_feed
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
  import abx_feed_pkg::*;
  import abx_secded_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_pass_valid,
    output logic                      o_pass_ready,
    input  pass_t                     i_pass,
    input  logic                      i_acc_ready,
    output logic                      o_spa_valid,
    input  logic                      i_spa_ready,
    output sp_req_t                   o_spa_req,
    input  logic                      i_spa_rsp_valid,
    input  sp_rsp_t                   i_spa_rsp,
    output logic                      o_spb_valid,
    input  logic                      i_spb_ready,
    output sp_req_t                   o_spb_req,
    input  logic                      i_spb_rsp_valid,
    input  sp_rsp_t                   i_spb_rsp,
    output logic                      o_spmx_valid,
    input  logic                      i_spmx_ready,
    output sp_req_t                   o_spmx_req,
    input  logic                      i_spmx_rsp_valid,
    input  sp_rsp_t                   i_spmx_rsp,
    output a_op_t    [ARRAY_ROWS-1:0] o_a,
    output b_op_t    [ARRAY_COLS-1:0] o_b,
    output bsum_t                     o_bsum,
    output logic                      o_mx_valid,
    output mx_blk_t                   o_mx,
    input  logic     [   NUM_CTX-1:0] i_ctx_abort,
    output logic     [   NUM_CTX-1:0] o_ctx_idle,
    output logic                      o_skip_valid,
    output logic     [PASS_SEQ_W-1:0] o_skip_seq,
    output logic                      o_err_valid,
    output job_err_t                  o_err,
    output logic                      o_busy
);

  localparam int unsigned TAIL = ((ARRAY_ROWS > ARRAY_COLS + 1) ? ARRAY_ROWS : ARRAY_COLS + 1) + 1;
  localparam int unsigned TAIL_W = $clog2(TAIL + 1);
  localparam logic [PASS_PTR_W-1:0] PASS_SLOTS_PTR = PASS_PTR_W'(PASS_SLOTS);
  localparam int unsigned ENTRY_WORDS = ($bits(entry_t) + DATA_W - 1) / DATA_W;
  localparam int unsigned TABLE_CHECK_W = ENTRY_WORDS * CHECK_W;

  // Table pointers and kill flags, triplicated against upsets
  typedef struct packed {
    logic [PASS_PTR_W-1:0] head;
    logic [PASS_PTR_W-1:0] emit;
    logic [CHUNK_W-1:0]    chunk;
    logic [PASS_PTR_W-1:0] gen_a;
    logic [PASS_PTR_W-1:0] gen_b;
    logic [PASS_PTR_W-1:0] write_a;
    logic [PASS_PTR_W-1:0] write_b;
    logic [PASS_PTR_W-1:0] gen_scale_a;
    logic [PASS_PTR_W-1:0] gen_scale_b;
    logic [PASS_PTR_W-1:0] write_scale_a;
    logic [PASS_PTR_W-1:0] write_scale_b;
    logic [PASS_SLOTS-1:0] kill;
  } ptr_t;

  // Emitter state, triplicated as well
  typedef struct packed {
    logic                  drain_active;
    logic                  in_pass;
    logic [SLOT_W:0]       chunk_slots;
    logic [SLOT_W-1:0]     slot;
    logic [KSTEP_W-1:0]    step;
    logic [KSTEP_W-1:0]    pass_slots;
    fmt_in_e               fmt;
    logic [PASS_SEQ_W-1:0] seq;
    ctx_t                  ctx;
    logic [SPAN_W-1:0]     span;
  } emit_t;

  function automatic emit_t emit_reset();
    emit_t value;
    value = '0;
    value.fmt = FMT_INT8;
    value.span = SPAN_W'(MIN_SPAN);
    return value;
  endfunction

  localparam emit_t EMIT_RESET = emit_reset();

  // Pass table, filled in order and emptied by the emitter
  entry_t                           table_r          [PASS_SLOTS];
  entry_t                           entry_in;
  logic       [  TABLE_CHECK_W-1:0] table_check_r    [PASS_SLOTS];
  logic       [  TABLE_CHECK_W-1:0] table_check_in;
  entry_t                           table_fixed      [PASS_SLOTS];
  ptr_t                             ptr_nxt;
  ptr_t                             ptr;
  logic                             pass_take;

  // Generators and ports
  logic                             gen_a_done;
  logic                             gen_b_done;
  logic                             op_a_valid;
  logic                             op_a_ready;
  op_t                              op_a;
  line_addr_t                       addr_a;
  logic                             op_b_valid;
  logic                             op_b_ready;
  op_t                              op_b;
  line_addr_t                       addr_b;
  logic                             rsp_a_valid;
  logic                             rsp_a_pop;
  rsp_t                             rsp_a;
  logic                             rsp_b_valid;
  logic                             rsp_b_pop;
  rsp_t                             rsp_b;

  // Scale walkers and port
  logic                             gen_scale_a_done;
  logic                             gen_scale_b_done;
  logic                             rsp_mx_valid;
  logic                             rsp_mx_pop;
  rsp_t                             rsp_mx;
  logic                             scales_past;

  // Transpose buffers
  logic                             write_a_end;
  logic                             write_b_end;
  logic                             write_scale_a_end;
  logic                             write_scale_b_end;
  logic                             poison_a;
  logic                             poison_b;
  logic                             poison_scale_a;
  logic                             poison_scale_b;
  logic                             scale_a_pop;
  logic                             scale_b_pop;
  logic                             fill_a_complete;
  logic       [PASS_IDX_W-1:0]      fill_a_owner;
  logic                             fill_b_complete;
  logic       [PASS_IDX_W-1:0]      fill_b_owner;
  logic                             scale_a_complete;
  logic       [PASS_IDX_W-1:0]      scale_a_owner;
  logic                             scale_b_complete;
  logic       [PASS_IDX_W-1:0]      scale_b_owner;
  logic       [ARRAY_ROWS-1:0][8:0] slot_a;
  logic       [ARRAY_COLS-1:0][8:0] slot_b;
  logic       [ARRAY_ROWS-1:0][7:0] scale_a;
  logic       [ARRAY_COLS-1:0][7:0] scale_b;

  // Emitter
  logic       [PASS_IDX_W-1:0]      emit_idx;
  fmt_in_e                          emit_fmt;
  ctx_t                             emit_ctx;
  logic                             emit_valid;
  logic                             emit_mx;
  logic       [   CHUNK_W-1:0]      emit_chunk_final;
  logic       [   KSTEP_W-1:0]      emit_slots;
  logic       [    SLOT_W-1:0]      emit_slots_less;
  logic                             chunk_ready;
  logic                             transfer;
  logic                             transfer_scale;
  logic                             skip;
  emit_t                            em_nxt;
  emit_t                            em;
  logic                             fp;
  logic                             mx;
  logic                             slot_pass_last;
  logic                             slot_block_first;
  logic                             slot_block_last;
  logic                             slot_first;
  logic                             slot_last;
  logic                             span_met;
  logic                             emit;
  logic                             chunk_end;
  logic                             busy_r;

  // Slot stage
  op_ctrl_t                         ctrl_nxt;
  op_ctrl_t                         ctrl_r;
  logic       [ARRAY_ROWS-1:0][8:0] a_nxt;
  logic       [ARRAY_COLS-1:0][8:0] b_nxt;
  logic       [ARRAY_ROWS-1:0][8:0] a_r;
  logic       [ARRAY_COLS-1:0][8:0] b_r;
  logic       [ARRAY_ROWS-1:0]      nan_a_now;
  logic       [ARRAY_COLS-1:0]      nan_b_now;
  logic       [ARRAY_ROWS-1:0]      nan_a_r;
  logic       [ARRAY_COLS-1:0]      nan_b_r;
  logic                             mx_valid_r;
  mx_blk_t                          mx_r;

  // Errors and idle
  logic       [   NUM_CTX-1:0]      poison_pending_r;
  logic       [   NUM_CTX-1:0]      poison_pick;
  logic       [   NUM_CTX-1:0]      poison_found;
  ctx_t                             poison_ctx;
  logic                             err_valid_r;
  job_err_t                         err_r;
  logic       [    TAIL_W-1:0]      tail_r           [   NUM_CTX];

  // Views of every table entry for the A and B operands
  gen_view_t                        gen_view_a       [PASS_SLOTS];
  gen_view_t                        gen_view_b       [PASS_SLOTS];
  fill_view_t                       fill_view_a      [PASS_SLOTS];
  fill_view_t                       fill_view_b      [PASS_SLOTS];

  always_comb begin
    for (int i = 0; i < PASS_SLOTS; i++) begin
      gen_view_a[i].kill = ptr.kill[i];
      gen_view_a[i].fmt = table_fixed[i].fmt;
      gen_view_a[i].buffered = !table_fixed[i].trans_a;
      gen_view_a[i].k_len = table_fixed[i].k_len;
      gen_view_a[i].count = LANE_COUNT_W'(table_fixed[i].rows);
      gen_view_a[i].tile = OFFSET_W'(table_fixed[i].tile_m);
      gen_view_a[i].base = table_fixed[i].a_base;
      gen_view_a[i].mx_base = table_fixed[i].mx_a_base;

      gen_view_b[i].kill = ptr.kill[i];
      gen_view_b[i].fmt = table_fixed[i].fmt;
      gen_view_b[i].buffered = table_fixed[i].trans_b;
      gen_view_b[i].k_len = table_fixed[i].k_len;
      gen_view_b[i].count = LANE_COUNT_W'(table_fixed[i].cols);
      gen_view_b[i].tile = OFFSET_W'(table_fixed[i].tile_n);
      gen_view_b[i].base = table_fixed[i].b_base;
      gen_view_b[i].mx_base = table_fixed[i].mx_b_base;

      // Byte offset of the tile in a direct line, or in each half of a
      // four-bit pair line
      fill_view_a[i].kill = ptr.kill[i];
      fill_view_a[i].fmt = table_fixed[i].fmt;
      fill_view_a[i].buffered = !table_fixed[i].trans_a;
      fill_view_a[i].k_len = table_fixed[i].k_len;
      fill_view_a[i].count = LANE_COUNT_W'(table_fixed[i].rows);
      fill_view_a[i].elem_offset = is_pair(table_fixed[i].fmt) ? SLOT_W'(gen_view_a[i].tile[SLOT_W-1:1]) :
          gen_view_a[i].tile[SLOT_W-1:0];
      fill_view_a[i].scale_offset = gen_view_a[i].tile[SLOT_W-1:0];

      fill_view_b[i].kill = ptr.kill[i];
      fill_view_b[i].fmt = table_fixed[i].fmt;
      fill_view_b[i].buffered = table_fixed[i].trans_b;
      fill_view_b[i].k_len = table_fixed[i].k_len;
      fill_view_b[i].count = LANE_COUNT_W'(table_fixed[i].cols);
      fill_view_b[i].elem_offset = is_pair(table_fixed[i].fmt) ? SLOT_W'(gen_view_b[i].tile[SLOT_W-1:1]) :
          gen_view_b[i].tile[SLOT_W-1:0];
      fill_view_b[i].scale_offset = gen_view_b[i].tile[SLOT_W-1:0];
    end
  end

  // Keep the operand fields of a pass; the rest is for the accumulator
  always_comb begin
    entry_in.seq       = i_pass.id[PASS_SEQ_W-1:0];
    entry_in.ctx       = i_pass.ctx;
    entry_in.fmt       = i_pass.fmt;
    entry_in.trans_a   = i_pass.trans_a;
    entry_in.trans_b   = i_pass.trans_b;
    entry_in.a_base    = i_pass.a_base;
    entry_in.b_base    = i_pass.b_base;
    entry_in.mx_a_base = i_pass.mx_a_base;
    entry_in.mx_b_base = i_pass.mx_b_base;
    entry_in.tile_m    = i_pass.tile_m;
    entry_in.tile_n    = i_pass.tile_n;
    entry_in.k_len     = i_pass.k_len;
    entry_in.rows      = i_pass.rows;
    entry_in.cols      = i_pass.cols;
  end

  logic unused;
  assign unused = ^{i_pass.id[PASS_ID_W-1:PASS_SEQ_W], i_pass.tile, i_pass.first_k, i_pass.last_k,
                    i_pass.retry, i_pass.m0, i_pass.n0, i_pass.vec_half, i_pass.rb_last,
                    i_pass.job_last, ptr.head[PASS_IDX_W], ptr.emit[PASS_IDX_W]};

  // Accept passes while the table has room
  assign o_pass_ready = (ptr.head - ptr.emit) != PASS_SLOTS_PTR;
  assign pass_take = i_pass_valid && o_pass_ready && i_acc_ready;

  // Store a pass with check bits; readers see every entry corrected
  abx_feed_ecc_enc #(
      .WIDTH($bits(entry_t))
  ) u_table_enc (
      .i_data (entry_in),
      .o_check(table_check_in)
  );

  always_ff @(posedge i_clk) begin
    if (pass_take) begin
      table_r[ptr.head[PASS_IDX_W-1:0]]       <= entry_in;
      table_check_r[ptr.head[PASS_IDX_W-1:0]] <= table_check_in;
    end
  end

  for (genvar i = 0; i < PASS_SLOTS; i++) begin : g_table_fix
    abx_feed_ecc_dec #(
        .WIDTH($bits(entry_t))
    ) u_fix (
        .i_data (table_r[i]),
        .i_check(table_check_r[i]),
        .o_data (table_fixed[i])
    );
  end

  // Step the pointers and kill passes of an aborted context that have
  // not started
  always_comb begin
    ptr_nxt = ptr;
    ptr_nxt.head = ptr.head + PASS_PTR_W'(pass_take);
    ptr_nxt.gen_a = ptr.gen_a + PASS_PTR_W'(gen_a_done);
    ptr_nxt.gen_b = ptr.gen_b + PASS_PTR_W'(gen_b_done);
    ptr_nxt.write_a = ptr.write_a + PASS_PTR_W'(write_a_end);
    ptr_nxt.write_b = ptr.write_b + PASS_PTR_W'(write_b_end);
    ptr_nxt.gen_scale_a = ptr.gen_scale_a + PASS_PTR_W'(gen_scale_a_done);
    ptr_nxt.gen_scale_b = ptr.gen_scale_b + PASS_PTR_W'(gen_scale_b_done);
    ptr_nxt.write_scale_a = ptr.write_scale_a + PASS_PTR_W'(write_scale_a_end);
    ptr_nxt.write_scale_b = ptr.write_scale_b + PASS_PTR_W'(write_scale_b_end);
    if (skip || (transfer && ptr.chunk == emit_chunk_final)) begin
      ptr_nxt.emit  = ptr.emit + 1'b1;
      ptr_nxt.chunk = '0;
    end else if (transfer) begin
      ptr_nxt.chunk = ptr.chunk + 1'b1;
    end
    for (int i = 0; i < PASS_SLOTS; i++) begin
      if (PASS_IDX_W'(i) == ptr.head[PASS_IDX_W-1:0] && pass_take) begin
        ptr_nxt.kill[i] = i_ctx_abort[i_pass.ctx];
      end else if (i_ctx_abort[table_fixed[i].ctx] &&
                   !(PASS_IDX_W'(i) == emit_idx && ptr.chunk != '0)) begin
        ptr_nxt.kill[i] = 1'b1;
      end
    end
  end

  abx_vote #(
      .WIDTH($bits(ptr_t))
  ) u_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ptr_nxt),
      .o_q    (ptr)
  );

  // Line requests for A
  abx_feed_gen #(
      .PITCH_BUFFERED(A_PITCH_NT),
      .PITCH_DIRECT  (A_PITCH_T)
  ) u_gen_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass_valid(ptr.gen_a != ptr.head),
      .i_pass_idx  (ptr.gen_a[PASS_IDX_W-1:0]),
      .i_view      (gen_view_a[ptr.gen_a[PASS_IDX_W-1:0]]),
      .o_pass_done (gen_a_done),
      .o_op_valid  (op_a_valid),
      .i_op_ready  (op_a_ready),
      .o_op        (op_a),
      .o_addr      (addr_a)
  );

  abx_feed_port u_port_a (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_op_valid    (op_a_valid),
      .o_op_ready    (op_a_ready),
      .i_op          (op_a),
      .i_addr        (addr_a),
      .o_sp_valid    (o_spa_valid),
      .i_sp_ready    (i_spa_ready),
      .o_sp_req      (o_spa_req),
      .i_sp_rsp_valid(i_spa_rsp_valid),
      .i_sp_rsp      (i_spa_rsp),
      .o_rsp_valid   (rsp_a_valid),
      .i_rsp_pop     (rsp_a_pop),
      .o_rsp         (rsp_a)
  );

  abx_feed_xbuf #(
      .LANES(ARRAY_ROWS)
  ) u_xbuf_a (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rsp_valid     (rsp_a_valid),
      .i_rsp           (rsp_a),
      .i_view          (fill_view_a[rsp_a.op.tidx]),
      .o_rsp_pop       (rsp_a_pop),
      .o_pass_end      (write_a_end),
      .o_poison        (poison_a),
      .i_scale_rsp_valid(rsp_mx_valid && rsp_mx.op.side == SIDE_A),
      .i_scale_rsp     (rsp_mx),
      .i_scale_view    (fill_view_a[rsp_mx.op.tidx]),
      .o_scale_rsp_pop (scale_a_pop),
      .o_scale_pass_end(write_scale_a_end),
      .o_scale_poison  (poison_scale_a),
      .o_fill_complete (fill_a_complete),
      .o_fill_owner    (fill_a_owner),
      .o_scale_complete(scale_a_complete),
      .o_scale_owner   (scale_a_owner),
      .i_transfer      (transfer),
      .i_transfer_scale(transfer_scale),
      .i_discard       (skip),
      .i_discard_idx   (emit_idx),
      .i_shift         (emit),
      .i_scale_shift   (emit && mx && slot_block_last),
      .o_slot          (slot_a),
      .o_scale         (scale_a)
  );

  // Line requests for B, the same machinery with the B view
  abx_feed_gen #(
      .PITCH_BUFFERED(B_PITCH_T),
      .PITCH_DIRECT  (B_PITCH_NT)
  ) u_gen_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pass_valid(ptr.gen_b != ptr.head),
      .i_pass_idx  (ptr.gen_b[PASS_IDX_W-1:0]),
      .i_view      (gen_view_b[ptr.gen_b[PASS_IDX_W-1:0]]),
      .o_pass_done (gen_b_done),
      .o_op_valid  (op_b_valid),
      .i_op_ready  (op_b_ready),
      .o_op        (op_b),
      .o_addr      (addr_b)
  );

  abx_feed_port u_port_b (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_op_valid    (op_b_valid),
      .o_op_ready    (op_b_ready),
      .i_op          (op_b),
      .i_addr        (addr_b),
      .o_sp_valid    (o_spb_valid),
      .i_sp_ready    (i_spb_ready),
      .o_sp_req      (o_spb_req),
      .i_sp_rsp_valid(i_spb_rsp_valid),
      .i_sp_rsp      (i_spb_rsp),
      .o_rsp_valid   (rsp_b_valid),
      .i_rsp_pop     (rsp_b_pop),
      .o_rsp         (rsp_b)
  );

  abx_feed_xbuf #(
      .LANES(ARRAY_COLS)
  ) u_xbuf_b (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rsp_valid     (rsp_b_valid),
      .i_rsp           (rsp_b),
      .i_view          (fill_view_b[rsp_b.op.tidx]),
      .o_rsp_pop       (rsp_b_pop),
      .o_pass_end      (write_b_end),
      .o_poison        (poison_b),
      .i_scale_rsp_valid(rsp_mx_valid && rsp_mx.op.side == SIDE_B),
      .i_scale_rsp     (rsp_mx),
      .i_scale_view    (fill_view_b[rsp_mx.op.tidx]),
      .o_scale_rsp_pop (scale_b_pop),
      .o_scale_pass_end(write_scale_b_end),
      .o_scale_poison  (poison_scale_b),
      .o_fill_complete (fill_b_complete),
      .o_fill_owner    (fill_b_owner),
      .o_scale_complete(scale_b_complete),
      .o_scale_owner   (scale_b_owner),
      .i_transfer      (transfer),
      .i_transfer_scale(transfer_scale),
      .i_discard       (skip),
      .i_discard_idx   (emit_idx),
      .i_shift         (emit),
      .i_scale_shift   (emit && mx && slot_block_last),
      .o_slot          (slot_b),
      .o_scale         (scale_b)
  );

  // Scale lines of MXFP4 passes on their own port, all of a pass's A lines
  // and then its B lines, pass after pass. A pass without scales sends an
  // end marker for each side, so that the writers keep count.
  if (FP_ENABLE) begin : g_scale
    logic       op_scale_a_valid;
    logic       op_scale_b_valid;
    logic       op_scale_ready;
    op_t        op_scale_a;
    op_t        op_scale_b;
    line_addr_t addr_scale_a;
    line_addr_t addr_scale_b;

    abx_feed_gen #(
        .PITCH_SCALE_K(MX_PITCH_A_T),
        .SCALES       (1'b1),
        .SIDE         (SIDE_A)
    ) u_gen_scale_a (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_pass_valid(ptr.gen_scale_a != ptr.head && ptr.gen_scale_a == ptr.gen_scale_b),
        .i_pass_idx  (ptr.gen_scale_a[PASS_IDX_W-1:0]),
        .i_view      (gen_view_a[ptr.gen_scale_a[PASS_IDX_W-1:0]]),
        .o_pass_done (gen_scale_a_done),
        .o_op_valid  (op_scale_a_valid),
        .i_op_ready  (op_scale_ready),
        .o_op        (op_scale_a),
        .o_addr      (addr_scale_a)
    );

    abx_feed_gen #(
        .PITCH_SCALE_K(MX_PITCH_B_T),
        .SCALES       (1'b1),
        .SIDE         (SIDE_B)
    ) u_gen_scale_b (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_pass_valid(ptr.gen_scale_b != ptr.gen_scale_a),
        .i_pass_idx  (ptr.gen_scale_b[PASS_IDX_W-1:0]),
        .i_view      (gen_view_b[ptr.gen_scale_b[PASS_IDX_W-1:0]]),
        .o_pass_done (gen_scale_b_done),
        .o_op_valid  (op_scale_b_valid),
        .i_op_ready  (op_scale_ready),
        .o_op        (op_scale_b),
        .o_addr      (addr_scale_b)
    );

    abx_feed_port u_port_mx (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_op_valid    (op_scale_a_valid || op_scale_b_valid),
        .o_op_ready    (op_scale_ready),
        .i_op          (op_scale_a_valid ? op_scale_a : op_scale_b),
        .i_addr        (op_scale_a_valid ? addr_scale_a : addr_scale_b),
        .o_sp_valid    (o_spmx_valid),
        .i_sp_ready    (i_spmx_ready),
        .o_sp_req      (o_spmx_req),
        .i_sp_rsp_valid(i_spmx_rsp_valid),
        .i_sp_rsp      (i_spmx_rsp),
        .o_rsp_valid   (rsp_mx_valid),
        .i_rsp_pop     (rsp_mx_pop),
        .o_rsp         (rsp_mx)
    );

    // Hand each line to its side's buffer
    assign rsp_mx_pop = rsp_mx.op.side == SIDE_A ? scale_a_pop : scale_b_pop;

    // A pass starts once both scale writers are past it
    assign scales_past = ptr.write_scale_a != ptr.emit && ptr.write_scale_b != ptr.emit;

`ifndef SYNTHESIS
    // The walkers take turns, never both at once
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(op_scale_a_valid && op_scale_b_valid));
`endif
  end else begin : g_no_scale
    assign gen_scale_a_done = 1'b0;
    assign gen_scale_b_done = 1'b0;
    assign rsp_mx_valid = 1'b0;
    assign rsp_mx_pop = 1'b0;
    assign rsp_mx = '0;
    assign scales_past = 1'b1;
    assign o_spmx_valid = 1'b0;
    assign o_spmx_req = '0;

    // No scale port without FP formats
    logic unused_mx;
    assign unused_mx = ^{i_spmx_ready, i_spmx_rsp_valid, i_spmx_rsp, scale_a_pop, scale_b_pop,
                         rsp_mx_pop};
  end

  // Next chunk to emit
  assign emit_idx = ptr.emit[PASS_IDX_W-1:0];
  assign emit_fmt = table_fixed[emit_idx].fmt;
  assign emit_ctx = table_fixed[emit_idx].ctx;
  assign emit_valid = ptr.emit != ptr.head;
  assign emit_mx = FP_ENABLE && emit_fmt == FMT_MXFP4;
  assign emit_chunk_final = last_chunk(emit_fmt, table_fixed[emit_idx].k_len);
  assign emit_slots = pass_slots(emit_fmt, table_fixed[emit_idx].k_len);
  assign emit_slots_less = SLOT_W'(emit_slots - 1'b1);

  assign chunk_ready = fill_a_complete && fill_a_owner == emit_idx &&
      fill_b_complete && fill_b_owner == emit_idx &&
      (ptr.chunk != '0 || (scales_past && (!emit_mx ||
       (scale_a_complete && scale_a_owner == emit_idx &&
        scale_b_complete && scale_b_owner == emit_idx))));

  // Hand a chunk over as the previous one sends its last slot
  assign chunk_end = emit && ({1'b0, em.slot} + 1'b1) == em.chunk_slots;
  // A pass starts only if its context is not being aborted, and once
  // started it runs to its end so no cell keeps a partial sum
  assign transfer = emit_valid && !ptr.kill[emit_idx] &&
      (ptr.chunk != '0 || !i_ctx_abort[emit_ctx]) && chunk_ready &&
      (!em.drain_active || chunk_end);
  assign transfer_scale = transfer && emit_mx && ptr.chunk == '0;

  // Drop a killed pass once every writer is past it
  assign skip = emit_valid && ptr.kill[emit_idx] && ptr.write_a != ptr.emit &&
      ptr.write_b != ptr.emit && scales_past;

  // Name a dropped pass to the accumulator, which then retires it without drains. The
  // report is voted because a lost one hangs an accumulator slot and a false one cuts a
  // pass short.
  logic [PASS_SEQ_W:0] skip_nxt;
  logic [PASS_SEQ_W:0] skip_r;

  assign skip_nxt = skip ? {1'b1, table_fixed[emit_idx].seq} : '0;

  abx_vote #(
      .WIDTH(PASS_SEQ_W + 1)
  ) u_skip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (skip_nxt),
      .o_q    (skip_r)
  );

  assign o_skip_valid = skip_r[PASS_SEQ_W];
  assign o_skip_seq   = skip_r[PASS_SEQ_W-1:0];

  // Latch the pass at its first chunk and walk the slots of each chunk
  // in the drain half
  always_comb begin
    em_nxt = em;
    if (transfer && ptr.chunk == '0) begin
      em_nxt.fmt = emit_fmt;
      em_nxt.seq = table_fixed[emit_idx].seq;
      em_nxt.ctx = emit_ctx;
      em_nxt.pass_slots = emit_slots;
    end
    if (transfer) begin
      em_nxt.drain_active = 1'b1;
      em_nxt.chunk_slots = (ptr.chunk == emit_chunk_final) ?
          {1'b0, emit_slots_less} + 1'b1 : (SLOT_W + 1)'(LINE_BYTES);
      em_nxt.slot = '0;
      if (ptr.chunk == '0) begin
        em_nxt.step = '0;
      end else if (emit) begin
        em_nxt.step = em.step + 1'b1;
      end
    end else if (emit) begin
      em_nxt.drain_active = !chunk_end;
      em_nxt.slot = em.slot + 1'b1;
      em_nxt.step = em.step + 1'b1;
    end
    if (emit) begin
      em_nxt.in_pass = !slot_pass_last;
    end
    if (emit && slot_last) begin
      em_nxt.span = SPAN_W'(1);
    end else if (em.span != SPAN_W'(MIN_SPAN)) begin
      em_nxt.span = em.span + 1'b1;
    end
  end

  abx_vote #(
      .WIDTH($bits(emit_t)),
      .RESET(EMIT_RESET)
  ) u_emit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (em_nxt),
      .o_q    (em)
  );

  // Slot position in the pass and its block
  assign fp = is_fp(em.fmt);
  assign mx = FP_ENABLE && em.fmt == FMT_MXFP4;
  assign slot_pass_last = em.step == em.pass_slots - 1'b1;
  assign slot_block_first = mx ? em.step[3:0] == '0 : em.step[4:0] == '0;
  assign slot_block_last = mx ? em.step[3:0] == '1 : em.step[4:0] == '1;
  assign slot_first = fp ? slot_block_first : em.step == '0;
  assign slot_last = fp ? slot_block_last : slot_pass_last;

  // Hold an end tag until the cell's previous drain is far enough back.
  // A short INT pass thus waits before its last slot, not after it.
  assign span_met = em.span == SPAN_W'(MIN_SPAN) || (mx && em.span >= SPAN_W'(MX_SPAN));
  assign emit = em.drain_active && (!slot_last || span_met);

  // Array busy from a pass's first slot to its last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= emit || em.in_pass;
    end
  end

  assign o_busy = busy_r;

  // Feed NaN elements as zero, keeping a parity error visible
  always_comb begin
    ctrl_nxt = '0;
    ctrl_nxt.valid = emit;
    ctrl_nxt.first = emit && slot_first;
    ctrl_nxt.last = emit && slot_last;
    ctrl_nxt.pass_last = emit && slot_pass_last;
    ctrl_nxt.fmt = em.fmt;
    ctrl_nxt.pass_seq = em.seq;
    ctrl_nxt.parity = ^{ctrl_nxt.valid, ctrl_nxt.first, ctrl_nxt.last, ctrl_nxt.pass_last,
                        ctrl_nxt.fmt, ctrl_nxt.pass_seq};
    for (int r = 0; r < ARRAY_ROWS; r++) begin
      a_nxt[r] = emit ? slot_a[r] : '0;
      nan_a_now[r] = FP_ENABLE && emit && em.fmt == FMT_E4M3 && e4m3_nan(slot_a[r][6:0]);
      if (nan_a_now[r]) begin
        a_nxt[r] = {slot_a[r][8] ^ ^slot_a[r][7:0], 8'd0};
      end
    end
    for (int c = 0; c < ARRAY_COLS; c++) begin
      b_nxt[c] = emit ? slot_b[c] : '0;
      nan_b_now[c] = FP_ENABLE && emit && em.fmt == FMT_E4M3 && e4m3_nan(slot_b[c][6:0]);
      if (nan_b_now[c]) begin
        b_nxt[c] = {slot_b[c][8] ^ ^slot_b[c][7:0], 8'd0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      a_r    <= '0;
      b_r    <= '0;
    end else begin
      ctrl_r <= ctrl_nxt;
      a_r    <= a_nxt;
      b_r    <= b_nxt;
    end
  end

  abx_feed_skew u_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctrl (ctrl_r),
      .i_a    (a_r),
      .i_b    (b_r),
      .o_a    (o_a),
      .o_b    (o_b),
      .o_bsum (o_bsum)
  );

  // One MX record per FP block, sent with the block's last slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nan_a_r    <= '0;
      nan_b_r    <= '0;
      mx_valid_r <= 1'b0;
      mx_r       <= '0;
    end else begin
      mx_valid_r <= emit && fp && slot_block_last;
      if (emit && fp && slot_block_last) begin
        nan_a_r <= '0;
        nan_b_r <= '0;
        for (int r = 0; r < ARRAY_ROWS; r++) begin
          mx_r.scale_a[r] <= mx ? scale_a[r] : SCALE_ONE;
          mx_r.nan_a[r]   <= mx ? scale_a[r] == 8'hff : nan_a_r[r] || nan_a_now[r];
        end
        for (int c = 0; c < ARRAY_COLS; c++) begin
          mx_r.scale_b[c] <= mx ? scale_b[c] : SCALE_ONE;
          mx_r.nan_b[c]   <= mx ? scale_b[c] == 8'hff : nan_b_r[c] || nan_b_now[c];
        end
        mx_r.pass_seq  <= em.seq;
        mx_r.pass_last <= slot_pass_last;
      end else begin
        nan_a_r <= nan_a_r | nan_a_now;
        nan_b_r <= nan_b_r | nan_b_now;
      end
    end
  end

  assign o_mx_valid = mx_valid_r;
  assign o_mx = mx_r;

  // Report poisoned lines, one context a cycle
  always_comb begin
    poison_pick = '0;
    poison_ctx  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (poison_pending_r[c]) begin
        poison_pick = '0;
        poison_pick[c] = 1'b1;
        poison_ctx = ctx_t'(c);
      end
    end
  end

  always_comb begin
    poison_found = '0;
    if (poison_a) begin
      poison_found[table_fixed[rsp_a.op.tidx].ctx] = 1'b1;
    end
    if (poison_b) begin
      poison_found[table_fixed[rsp_b.op.tidx].ctx] = 1'b1;
    end
    if (poison_scale_a || poison_scale_b) begin
      poison_found[table_fixed[rsp_mx.op.tidx].ctx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_pending_r <= '0;
      err_valid_r      <= 1'b0;
      err_r            <= '0;
    end else begin
      poison_pending_r <= ((poison_pending_r & ~poison_pick) | poison_found) & ~i_ctx_abort;
      err_valid_r      <= poison_pick != '0;
      err_r.ctx        <= poison_ctx;
      err_r.code       <= ST_POISON;
      err_r.detail     <= '0;
      err_r.addr       <= '0;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // A context is idle with no live pass in the table or the drain half and
  // no slot of it left in the skew. Killed passes are inert: they emit
  // nothing and their lines are dropped, so they need not hold the context.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '{default: '0};
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (emit && em.ctx == ctx_t'(c)) begin
          tail_r[c] <= TAIL_W'(TAIL);
        end else if (tail_r[c] != '0) begin
          tail_r[c] <= tail_r[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_idle[c] = tail_r[c] == '0 && !(em.drain_active && em.ctx == ctx_t'(c));
      for (int i = 0; i < PASS_SLOTS; i++) begin
        if (PASS_PTR_W'(i) < ptr.head - ptr.emit &&
            table_fixed[PASS_IDX_W'(ptr.emit + PASS_PTR_W'(i))].ctx == ctx_t'(c) &&
            !ptr.kill[PASS_IDX_W'(ptr.emit + PASS_PTR_W'(i))]) begin
          o_ctx_idle[c] = 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Ready never waits for valid
  assert property (i_pass_valid && !(o_pass_ready && i_acc_ready) |=> i_pass_valid && $stable(
      i_pass
  ));
  // Drains of a cell at least MIN_SPAN cycles apart, MX_SPAN in MXFP4
  assert property (ctrl_nxt.last |-> em.span == SPAN_W'(MIN_SPAN) ||
                   (ctrl_nxt.fmt == FMT_MXFP4 && em.span >= SPAN_W'(MX_SPAN)));
  // Busy exactly while a pass is on the array
  assert property (emit |=> o_busy);
  assert property (ctrl_r.valid |-> o_busy);
  // Pointers stay ordered: emitter, writers, generators, head
  assert property (ptr.write_a - ptr.emit <= ptr.gen_a - ptr.emit);
  assert property (ptr.write_b - ptr.emit <= ptr.gen_b - ptr.emit);
  assert property (ptr.gen_a - ptr.emit <= ptr.head - ptr.emit);
  assert property (ptr.gen_b - ptr.emit <= ptr.head - ptr.emit);
  // Scale pointers stand still in builds without FP formats
  if (FP_ENABLE) begin : g_assert_scale
    assert property (ptr.write_scale_a - ptr.emit <= ptr.gen_scale_a - ptr.emit);
    assert property (ptr.write_scale_b - ptr.emit <= ptr.gen_scale_b - ptr.emit);
    assert property (ptr.gen_scale_b - ptr.emit <= ptr.gen_scale_a - ptr.emit);
    assert property (ptr.gen_scale_a - ptr.emit <= ptr.head - ptr.emit);
  end
  // A pass that started is never dropped
  assert property (transfer |-> !skip);
  // The last slot of a pass is the last slot of its chunk
  assert property (emit && slot_pass_last |-> chunk_end);
`endif

endmodule
