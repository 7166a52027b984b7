// Operand feeder

module abx_feed
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
  import abx_feed_pkg::*;
  import abx_spad_pkg::bank_t;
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


  // Pass table, filled in order and emptied by the emitter
  entry_t                           entry_in;
  entry_t                           entry_nxt         [PASS_SLOTS];
  entry_t                           pass_entry        [PASS_SLOTS];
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
  logic                             next_a_valid;
  bank_t                            next_a_bank;
  logic                             stuck_b_valid;
  bank_t                            stuck_b_bank;
  logic                             stuck_b_valid_r;
  bank_t                            stuck_b_bank_r;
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
  logic                             transfer;
  logic                             transfer_scale;
  logic                             skip;
  logic                             pass_done;
  logic                             emit;
  logic                             scale_shift;
  logic                             drain_active;
  ctx_t                             drain_ctx;
  op_ctrl_t                         ctrl;
  logic       [ARRAY_ROWS-1:0][8:0] slot_stage_a;
  logic       [ARRAY_COLS-1:0][8:0] slot_stage_b;

  // Errors and idle
  logic       [   NUM_CTX-1:0]      poison_pending_r;
  logic       [   NUM_CTX-1:0]      poison_pick;
  logic       [   NUM_CTX-1:0]      poison_found;
  ctx_t                             poison_ctx;
  logic                             err_valid_r;
  job_err_t                         err_r;
  logic       [    TAIL_W-1:0]      tail_r            [   NUM_CTX];

  // Views of every table entry for the A and B operands
  gen_view_t                        gen_view_a        [PASS_SLOTS];
  gen_view_t                        gen_view_b        [PASS_SLOTS];
  fill_view_t                       fill_view_a       [PASS_SLOTS];
  fill_view_t                       fill_view_b       [PASS_SLOTS];

  always_comb begin
    for (int i = 0; i < PASS_SLOTS; i++) begin
      gen_view_a[i].kill = ptr.kill[i];
      gen_view_a[i].fmt = pass_entry[i].fmt;
      gen_view_a[i].buffered = !pass_entry[i].trans_a;
      gen_view_a[i].k_len = pass_entry[i].k_len;
      gen_view_a[i].count = LANE_COUNT_W'(pass_entry[i].rows);
      gen_view_a[i].tile = OFFSET_W'(pass_entry[i].tile_m);
      gen_view_a[i].base = pass_entry[i].a_base;
      gen_view_a[i].mx_base = pass_entry[i].mx_a_base;

      gen_view_b[i].kill = ptr.kill[i];
      gen_view_b[i].fmt = pass_entry[i].fmt;
      gen_view_b[i].buffered = pass_entry[i].trans_b;
      gen_view_b[i].k_len = pass_entry[i].k_len;
      gen_view_b[i].count = LANE_COUNT_W'(pass_entry[i].cols);
      gen_view_b[i].tile = OFFSET_W'(pass_entry[i].tile_n);
      gen_view_b[i].base = pass_entry[i].b_base;
      gen_view_b[i].mx_base = pass_entry[i].mx_b_base;

      // Byte offset of the tile in a direct line, or in each half of a
      // four-bit pair line
      fill_view_a[i].kill = ptr.kill[i];
      fill_view_a[i].fmt = pass_entry[i].fmt;
      fill_view_a[i].buffered = !pass_entry[i].trans_a;
      fill_view_a[i].k_len = pass_entry[i].k_len;
      fill_view_a[i].count = LANE_COUNT_W'(pass_entry[i].rows);
      fill_view_a[i].elem_offset = is_pair(pass_entry[i].fmt) ?
          SLOT_W'(gen_view_a[i].tile[SLOT_W-1:1]) : gen_view_a[i].tile[SLOT_W-1:0];
      fill_view_a[i].scale_offset = gen_view_a[i].tile[SLOT_W-1:0];

      fill_view_b[i].kill = ptr.kill[i];
      fill_view_b[i].fmt = pass_entry[i].fmt;
      fill_view_b[i].buffered = pass_entry[i].trans_b;
      fill_view_b[i].k_len = pass_entry[i].k_len;
      fill_view_b[i].count = LANE_COUNT_W'(pass_entry[i].cols);
      fill_view_b[i].elem_offset = is_pair(pass_entry[i].fmt) ?
          SLOT_W'(gen_view_b[i].tile[SLOT_W-1:1]) : gen_view_b[i].tile[SLOT_W-1:0];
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

  // Store a pass in a triplicated entry. Readers take the vote straight
  // from the flops, because a check-bit correction here sat on the paths
  // into the request tags and the transpose buffers.
  for (genvar i = 0; i < PASS_SLOTS; i++) begin : g_table
    assign entry_nxt[i] = (pass_take && ptr.head[PASS_IDX_W-1:0] == PASS_IDX_W'(i)) ?
        entry_in : pass_entry[i];

    abx_vote #(
        .WIDTH($bits(entry_t))
    ) u_entry (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (entry_nxt[i]),
        .o_q    (pass_entry[i])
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
    if (pass_done) begin
      ptr_nxt.emit  = ptr.emit + 1'b1;
      ptr_nxt.chunk = '0;
    end else if (transfer) begin
      ptr_nxt.chunk = ptr.chunk + 1'b1;
    end
    for (int i = 0; i < PASS_SLOTS; i++) begin
      if (PASS_IDX_W'(i) == ptr.head[PASS_IDX_W-1:0] && pass_take) begin
        ptr_nxt.kill[i] = i_ctx_abort[i_pass.ctx];
      end else if (i_ctx_abort[pass_entry[i].ctx] &&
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
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_op_valid       (op_a_valid),
      .o_op_ready       (op_a_ready),
      .i_op             (op_a),
      .i_addr           (addr_a),
      .o_sp_valid       (o_spa_valid),
      .i_sp_ready       (i_spa_ready),
      .o_sp_req         (o_spa_req),
      .i_sp_rsp_valid   (i_spa_rsp_valid),
      .i_sp_rsp         (i_spa_rsp),
      .i_avoid_valid    (stuck_b_valid_r),
      .i_avoid_bank     (stuck_b_bank_r),
      .i_avoid_nxt_valid(stuck_b_valid),
      .i_avoid_nxt_bank (stuck_b_bank),
      .o_next_valid     (next_a_valid),
      .o_next_bank      (next_a_bank),
      .o_stuck_valid    (),
      .o_stuck_bank     (),
      .o_rsp_valid      (rsp_a_valid),
      .i_rsp_pop        (rsp_a_pop),
      .o_rsp            (rsp_a)
  );

  abx_feed_xbuf #(
      .LANES(ARRAY_ROWS)
  ) u_xbuf_a (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rsp_valid      (rsp_a_valid),
      .i_rsp            (rsp_a),
      .i_view           (fill_view_a[rsp_a.op.tidx]),
      .o_rsp_pop        (rsp_a_pop),
      .o_pass_end       (write_a_end),
      .o_poison         (poison_a),
      .i_scale_rsp_valid(rsp_mx_valid && rsp_mx.op.side == SIDE_A),
      .i_scale_rsp      (rsp_mx),
      .i_scale_view     (fill_view_a[rsp_mx.op.tidx]),
      .o_scale_rsp_pop  (scale_a_pop),
      .o_scale_pass_end (write_scale_a_end),
      .o_scale_poison   (poison_scale_a),
      .o_fill_complete  (fill_a_complete),
      .o_fill_owner     (fill_a_owner),
      .o_scale_complete (scale_a_complete),
      .o_scale_owner    (scale_a_owner),
      .i_transfer       (transfer),
      .i_transfer_scale (transfer_scale),
      .i_discard        (skip),
      .i_discard_idx    (emit_idx),
      .i_shift          (emit),
      .i_scale_shift    (scale_shift),
      .o_slot           (slot_a),
      .o_scale          (scale_a)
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
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_op_valid       (op_b_valid),
      .o_op_ready       (op_b_ready),
      .i_op             (op_b),
      .i_addr           (addr_b),
      .o_sp_valid       (o_spb_valid),
      .i_sp_ready       (i_spb_ready),
      .o_sp_req         (o_spb_req),
      .i_sp_rsp_valid   (i_spb_rsp_valid),
      .i_sp_rsp         (i_spb_rsp),
      .i_avoid_valid    (next_a_valid),
      .i_avoid_bank     (next_a_bank),
      .i_avoid_nxt_valid(1'b0),
      .i_avoid_nxt_bank ('0),
      .o_next_valid     (),
      .o_next_bank      (),
      .o_stuck_valid    (stuck_b_valid),
      .o_stuck_bank     (stuck_b_bank),
      .o_rsp_valid      (rsp_b_valid),
      .i_rsp_pop        (rsp_b_pop),
      .o_rsp            (rsp_b)
  );

  // Register port B's stuck bank before port A, which chooses its line
  // ahead from the unregistered one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stuck_b_valid_r <= 1'b0;
    end else begin
      stuck_b_valid_r <= stuck_b_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    stuck_b_bank_r <= stuck_b_bank;
  end

  abx_feed_xbuf #(
      .LANES(ARRAY_COLS)
  ) u_xbuf_b (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rsp_valid      (rsp_b_valid),
      .i_rsp            (rsp_b),
      .i_view           (fill_view_b[rsp_b.op.tidx]),
      .o_rsp_pop        (rsp_b_pop),
      .o_pass_end       (write_b_end),
      .o_poison         (poison_b),
      .i_scale_rsp_valid(rsp_mx_valid && rsp_mx.op.side == SIDE_B),
      .i_scale_rsp      (rsp_mx),
      .i_scale_view     (fill_view_b[rsp_mx.op.tidx]),
      .o_scale_rsp_pop  (scale_b_pop),
      .o_scale_pass_end (write_scale_b_end),
      .o_scale_poison   (poison_scale_b),
      .o_fill_complete  (fill_b_complete),
      .o_fill_owner     (fill_b_owner),
      .o_scale_complete (scale_b_complete),
      .o_scale_owner    (scale_b_owner),
      .i_transfer       (transfer),
      .i_transfer_scale (transfer_scale),
      .i_discard        (skip),
      .i_discard_idx    (emit_idx),
      .i_shift          (emit),
      .i_scale_shift    (scale_shift),
      .o_slot           (slot_b),
      .o_scale          (scale_b)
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
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_op_valid       (op_scale_a_valid || op_scale_b_valid),
        .o_op_ready       (op_scale_ready),
        .i_op             (op_scale_a_valid ? op_scale_a : op_scale_b),
        .i_addr           (op_scale_a_valid ? addr_scale_a : addr_scale_b),
        .o_sp_valid       (o_spmx_valid),
        .i_sp_ready       (i_spmx_ready),
        .o_sp_req         (o_spmx_req),
        .i_sp_rsp_valid   (i_spmx_rsp_valid),
        .i_sp_rsp         (i_spmx_rsp),
        .i_avoid_valid    (1'b0),
        .i_avoid_bank     ('0),
        .i_avoid_nxt_valid(1'b0),
        .i_avoid_nxt_bank ('0),
        .o_next_valid     (),
        .o_next_bank      (),
        .o_stuck_valid    (),
        .o_stuck_bank     (),
        .o_rsp_valid      (rsp_mx_valid),
        .i_rsp_pop        (rsp_mx_pop),
        .o_rsp            (rsp_mx)
    );

    // Hand each line to its side's buffer
    assign rsp_mx_pop  = rsp_mx.op.side == SIDE_A ? scale_a_pop : scale_b_pop;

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

  // Emit the passes in table order
  assign emit_idx = ptr.emit[PASS_IDX_W-1:0];

  abx_feed_emit u_emitter (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pass_valid      (ptr.emit != ptr.head),
      .i_pass_idx        (emit_idx),
      .i_entry           (pass_entry[emit_idx]),
      .i_kill            (ptr.kill[emit_idx]),
      .i_chunk           (ptr.chunk),
      .i_writers_past    (ptr.write_a != ptr.emit && ptr.write_b != ptr.emit && scales_past),
      .i_scales_past     (scales_past),
      .i_ctx_abort       (i_ctx_abort),
      .i_fill_a_complete (fill_a_complete),
      .i_fill_a_owner    (fill_a_owner),
      .i_fill_b_complete (fill_b_complete),
      .i_fill_b_owner    (fill_b_owner),
      .i_scale_a_complete(scale_a_complete),
      .i_scale_a_owner   (scale_a_owner),
      .i_scale_b_complete(scale_b_complete),
      .i_scale_b_owner   (scale_b_owner),
      .o_transfer        (transfer),
      .o_transfer_scale  (transfer_scale),
      .o_skip            (skip),
      .o_pass_done       (pass_done),
      .o_shift           (emit),
      .o_scale_shift     (scale_shift),
      .i_slot_a          (slot_a),
      .i_slot_b          (slot_b),
      .i_scale_a         (scale_a),
      .i_scale_b         (scale_b),
      .o_ctrl            (ctrl),
      .o_a               (slot_stage_a),
      .o_b               (slot_stage_b),
      .o_mx_valid        (o_mx_valid),
      .o_mx              (o_mx),
      .o_skip_valid      (o_skip_valid),
      .o_skip_seq        (o_skip_seq),
      .o_busy            (o_busy),
      .o_drain_active    (drain_active),
      .o_drain_ctx       (drain_ctx)
  );

  abx_feed_skew u_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_ctrl (ctrl),
      .i_a    (slot_stage_a),
      .i_b    (slot_stage_b),
      .o_a    (o_a),
      .o_b    (o_b),
      .o_bsum (o_bsum)
  );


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
      poison_found[pass_entry[rsp_a.op.tidx].ctx] = 1'b1;
    end
    if (poison_b) begin
      poison_found[pass_entry[rsp_b.op.tidx].ctx] = 1'b1;
    end
    if (poison_scale_a || poison_scale_b) begin
      poison_found[pass_entry[rsp_mx.op.tidx].ctx] = 1'b1;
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
        if (emit && drain_ctx == ctx_t'(c)) begin
          tail_r[c] <= TAIL_W'(TAIL);
        end else if (tail_r[c] != '0) begin
          tail_r[c] <= tail_r[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_idle[c] = tail_r[c] == '0 && !(drain_active && drain_ctx == ctx_t'(c));
      for (int i = 0; i < PASS_SLOTS; i++) begin
        if (PASS_PTR_W'(i) < ptr.head - ptr.emit &&
            pass_entry[PASS_IDX_W'(ptr.emit + PASS_PTR_W'(i))].ctx == ctx_t'(c) &&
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
`endif

endmodule
