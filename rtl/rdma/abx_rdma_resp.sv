// Read engine response path

module abx_rdma_resp
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_rdma_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_beat_valid,
    input  rd_beat_t                      i_beat,
    input  logic                          i_credit_take,
    output logic                          o_credit_ok,
    output logic                          o_ring_rsp_valid,
    output ring_rd_rsp_t                  o_ring_rsp,
    output logic                          o_err_valid,
    output job_err_t                      o_err,
    output logic                          o_sp_valid,
    input  logic                          i_sp_ready,
    output sp_req_t                       o_sp_req,
    output logic                          o_line_valid,
    output logic         [    SLOT_W-1:0] o_line_slot,
    input  logic         [   NUM_CTX-1:0] i_ctx_abort,
    input  logic         [NUM_QUEUES-1:0] i_q_kill,
    input  logic         [   NUM_CTX-1:0] i_port_abort,
    input  logic         [NUM_QUEUES-1:0] i_port_kill,
    output logic         [   NUM_CTX-1:0] o_ctx_busy,
    output logic         [NUM_QUEUES-1:0] o_q_busy
);

  localparam int unsigned CREDIT_W = $clog2(LINE_FIFO_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(LINE_FIFO_DEPTH + 1);

  if (LINE_FIFO_DEPTH < 2) begin : g_check_depth
    $error("abx_rdma_resp: RD_LINE_FIFO_DEPTH must be at least 2");
  end

  typedef logic [LINE_BYTES-1:0] byte_mask_t;

  // Rotate right by whole bytes, so byte off lands on byte 0
  function automatic line_t rotate_down(line_t data, logic [OFF_W-1:0] off);
    line_t result;
    result = data;
    for (int k = 0; k < OFF_W; k++) begin
      if (off[k]) begin
        result = (result >> (8 << k)) | (result << (LINE_W - (8 << k)));
      end
    end
    return result;
  endfunction

  // Set bytes 0 to count - 1
  function automatic byte_mask_t bytes_below(logic [OFF_W:0] count);
    byte_mask_t mask;
    for (int i = 0; i < LINE_BYTES; i++) begin
      mask[i] = (OFF_W + 1)'(i) < count;
    end
    return mask;
  endfunction

  function automatic line_t bit_mask(byte_mask_t mask);
    line_t bits;
    for (int i = 0; i < LINE_BYTES; i++) begin
      bits[8*i+:8] = {8{mask[i]}};
    end
    return bits;
  endfunction

  // Status detail of a failed load
  function automatic logic [7:0] read_detail(ld_kind_e kind);
    case (kind)
      LD_A: return RD_DETAIL_A;
      LD_B: return RD_DETAIL_B;
      LD_MX_A: return RD_DETAIL_A_SCALES;
      LD_MX_B: return RD_DETAIL_B_SCALES;
      LD_BIAS: return RD_DETAIL_BIAS;
      default: return RD_DETAIL_SCALE;
    endcase
  endfunction

  // Error flag per ID, gathered over a burst
  logic         [           NUM_IDS-1:0]                 burst_err_r;
  logic                                                  beat_err;
  logic                                                  beat_live;
  logic                                                  beat_ring;
  logic                                                  beat_operand;

  // Ring responses
  logic         [RING_BLOCK_BYTES*8-1:0]                 ring_data;
  logic                                                  ring_valid_r;
  qid_t                                                  ring_qid_r;
  logic                                                  ring_walk;
  ring_rd_rsp_t                                          ring_rsp_r;

  // Read errors
  logic                                                  err_valid_r;
  job_err_t                                              err_r;

  // Rotated beat, stage two
  logic                                                  s2_valid_r;
  qid_t                                                  s2_qid_r;
  ctx_t                                                  s2_ctx_r;
  logic         [            SLOT_W-1:0]                 s2_slot_r;
  line_addr_t                                            s2_line_r;
  logic                                                  s2_pair_rows_r;
  logic                                                  s2_odd_row_r;
  logic                                                  s2_short_r;
  logic                                                  s2_seg_first_r;
  logic                                                  s2_seg_last_r;
  logic                                                  s2_extra_r;
  byte_mask_t                                            s2_keep_r;
  byte_mask_t                                            s2_tail_r;
  line_t                                                 s2_rot_r;
  line_t        [        NUM_QUEUES-1:0]                 residue_r;

  // Line buffers
  logic                                                  join_push;
  logic                                                  flush_push;
  rd_line_t                                              join_line;
  rd_line_t                                              flush_line;
  line_t                                                 join_data;
  logic                                                  join_valid;
  logic                                                  join_pop;
  rd_line_t                                              join_head;
  logic                                                  flush_valid;
  logic                                                  flush_pop;
  rd_line_t                                              flush_head;
  logic                                                  join_ready_unused;
  logic                                                  flush_ready_unused;
  logic         [      FIFO_COUNT_W-1:0]                 join_count;
  logic         [      FIFO_COUNT_W-1:0]                 flush_count;
  logic         [          CREDIT_W-1:0]                 join_credit_r;
  logic         [          CREDIT_W-1:0]                 flush_credit_r;
  logic                                                  dead_return;

  // Output register
  logic                                                  load;
  logic                                                  pick_flush;
  rd_line_t                                              pick;
  logic                                                  pick_valid;
  logic                                                  pick_dead;
  logic                                                  sp_valid_r;
  rd_line_t                                              sp_line_r;
  logic                                                  sp_accept;
  logic                                                  sp_second_r;
  logic                                                  sp_done;
  logic                                                  line_valid_r;
  logic                                                  join_pop_r;
  logic                                                  flush_pop_r;
  logic                                                  popped_r;
  ctx_t                                                  popped_ctx_r;
  qid_t                                                  popped_qid_r;
  logic         [            SLOT_W-1:0]                 line_slot_r;
  line_t                                                 sp_half_data;

  // Lines held per context and queue
  logic         [           NUM_CTX-1:0][LINE_CNT_W-1:0] ctx_lines_r;
  logic         [        NUM_QUEUES-1:0][LINE_CNT_W-1:0] q_lines_r;

  assign beat_err = i_beat.err || burst_err_r[i_beat.id];
  assign beat_live = i_beat_valid && !i_beat.dead;
  assign beat_ring = beat_live && i_beat.ring;
  assign beat_operand = beat_live && !i_beat.ring;

  // Gather errors, assemble ring blocks, report operand errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_err_r  <= '0;
      ring_valid_r <= 1'b0;
      err_valid_r  <= 1'b0;
    end else begin
      if (i_beat_valid) begin
        burst_err_r[i_beat.id] <= !i_beat.last && beat_err;
      end
      ring_valid_r <= beat_ring && i_beat.last;
      err_valid_r  <= beat_operand && i_beat.last && beat_err;
    end
  end

  // Keep the first half of a ring block on a narrow bus
  if (RING_BEATS == 1) begin : g_ring_one
    assign ring_data = i_beat.data;
  end else begin : g_ring_two
    line_t [NUM_QUEUES-1:0] ring_half_r;

    always_ff @(posedge i_clk) begin
      if (beat_ring && !i_beat.last) begin
        ring_half_r[i_beat.qid] <= i_beat.data;
      end
    end

    assign ring_data = {i_beat.data, ring_half_r[i_beat.qid]};
  end

  always_ff @(posedge i_clk) begin
    if (beat_ring && i_beat.last) begin
      ring_qid_r <= i_beat.qid;
      ring_rsp_r.tag <= i_beat.entry.tag;
      ring_rsp_r.err <= beat_err;
      ring_rsp_r.data <= ring_data;
    end
    if (beat_operand && i_beat.last) begin
      err_r.ctx <= i_beat.ctx;
      err_r.code <= ST_READ_ERROR;
      err_r.detail <= read_detail(i_beat.entry.kind);
      err_r.addr <= {i_beat.entry.line_addr, LINE_SHIFT'(0)};
    end
  end

  // A killed queue or an aborted context gets no ring response
  assign ring_walk = !ring_rsp_r.tag[RING_TAG_W-1];
  assign o_ring_rsp_valid = ring_valid_r && !i_port_kill[ring_qid_r] &&
      !(ring_walk && i_port_abort[ring_rsp_r.tag[CTX_W-1:0]]);
  assign o_ring_rsp = ring_rsp_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Rotate the beat and prepare its masks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= beat_operand;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_operand) begin
      s2_qid_r <= i_beat.qid;
      s2_ctx_r <= i_beat.ctx;
      s2_slot_r <= i_beat.entry.slot;
      s2_line_r <= i_beat.entry.line0 +
          (line_addr_t'(i_beat.beat) << i_beat.entry.pair_rows);
      s2_pair_rows_r <= i_beat.entry.pair_rows;
      s2_odd_row_r <= i_beat.entry.odd_row;
      s2_short_r <= !i_beat.entry.tail[OFF_W-1];
      s2_seg_first_r <= i_beat.entry.seg_first && i_beat.beat == 8'd0;
      s2_seg_last_r <= i_beat.entry.seg_last && i_beat.last;
      s2_extra_r <= i_beat.entry.extra;
      s2_keep_r <= bytes_below((OFF_W + 1)'(LINE_BYTES) - (OFF_W + 1)'(i_beat.entry.off));
      s2_tail_r <= bytes_below((OFF_W + 1)'(i_beat.entry.tail) + 1'b1);
      s2_rot_r <= rotate_down(i_beat.data, i_beat.entry.off);
    end
  end

  // Join the residue with the new beat, flush the segment end
  always_comb begin
    line_t keep_bits;
    line_t tail_bits;
    keep_bits = bit_mask(s2_keep_r);
    tail_bits = bit_mask(s2_tail_r);
    join_data = (residue_r[s2_qid_r] & keep_bits) | (s2_rot_r & ~keep_bits);
    if (s2_seg_last_r && s2_extra_r) begin
      join_data = join_data & tail_bits;
    end

    join_line.slot  = s2_slot_r;
    join_line.ctx   = s2_ctx_r;
    join_line.qid   = s2_qid_r;
    join_line.addr  = s2_line_r;
    join_line.pair_rows = s2_pair_rows_r;
    join_line.odd_row = s2_odd_row_r;
    join_line.half_only = s2_pair_rows_r && s2_seg_last_r && s2_extra_r && s2_short_r;
    join_line.data  = join_data;

    flush_line.slot = s2_slot_r;
    flush_line.ctx  = s2_ctx_r;
    flush_line.qid  = s2_qid_r;
    flush_line.addr = s2_line_r + (line_addr_t'(1) << s2_pair_rows_r);
    flush_line.pair_rows = s2_pair_rows_r;
    flush_line.odd_row = s2_odd_row_r;
    flush_line.half_only = s2_pair_rows_r && s2_short_r;
    flush_line.data = s2_rot_r & tail_bits;
  end

  assign join_push  = s2_valid_r && !s2_seg_first_r;
  assign flush_push = s2_valid_r && s2_seg_last_r && !s2_extra_r;

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      residue_r[s2_qid_r] <= s2_rot_r;
    end
  end

  abx_fifo_ram #(
      .WIDTH($bits(rd_line_t)),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_join_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(join_push),
      .o_ready(join_ready_unused),
      .i_data (join_line),
      .o_valid(join_valid),
      .i_ready(join_pop),
      .o_data (join_head),
      .o_count(join_count)
  );

  abx_fifo_ram #(
      .WIDTH($bits(rd_line_t)),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_flush_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(flush_push),
      .o_ready(flush_ready_unused),
      .i_data (flush_line),
      .o_valid(flush_valid),
      .i_ready(flush_pop),
      .o_data (flush_head),
      .o_count(flush_count)
  );

  // Reserve room in both buffers for every operand beat accepted from R
  assign dead_return = i_beat_valid && !i_beat.ring && i_beat.dead;
  assign o_credit_ok = join_credit_r != '0 && flush_credit_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_credit_r  <= CREDIT_W'(LINE_FIFO_DEPTH);
      flush_credit_r <= CREDIT_W'(LINE_FIFO_DEPTH);
    end else begin
      join_credit_r <= join_credit_r - CREDIT_W'(i_credit_take) + CREDIT_W'(dead_return)
                       + CREDIT_W'(s2_valid_r && !join_push) + CREDIT_W'(join_pop_r);
      flush_credit_r <= flush_credit_r - CREDIT_W'(i_credit_take) + CREDIT_W'(dead_return)
                        + CREDIT_W'(s2_valid_r && !flush_push) + CREDIT_W'(flush_pop_r);
    end
  end

  // Drop lines of killed work, load the next one for the scratchpad. A
  // paired-row line is written as two half lines, its first half at the
  // line address and its second half at the next one. The second half of a
  // row's last line is skipped when it holds no byte of the row, because
  // there it would land on the next pair of rows.
  assign sp_done = sp_accept && (!sp_line_r.pair_rows || sp_second_r || sp_line_r.half_only);
  assign load = !sp_valid_r || sp_done;
  assign pick_flush = flush_valid;
  assign pick_valid = flush_valid || join_valid;
  assign pick = pick_flush ? flush_head : join_head;
  assign pick_dead = i_port_abort[pick.ctx] || i_port_kill[pick.qid];
  assign flush_pop = load && pick_flush;
  assign join_pop = load && !pick_flush && join_valid;
  assign sp_accept = sp_valid_r && i_sp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_valid_r <= 1'b0;
    end else if (load) begin
      sp_valid_r <= pick_valid && !pick_dead;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && pick_valid) begin
      sp_line_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_second_r <= 1'b0;
    end else if (load) begin
      sp_second_r <= 1'b0;
    end else if (sp_accept) begin
      sp_second_r <= 1'b1;
    end
  end

  // Place a half line in the half of the row's parity
  assign sp_half_data = sp_second_r ? {2{sp_line_r.data[LINE_W/2+:LINE_W/2]}} :
      {2{sp_line_r.data[0+:LINE_W/2]}};

  always_comb begin
    o_sp_req = '0;
    o_sp_req.we = 1'b1;
    o_sp_req.cw_en = '1;
    o_sp_req.addr = sp_line_r.addr;
    o_sp_req.wdata = sp_line_r.data;
    if (sp_line_r.pair_rows) begin
      o_sp_req.cw_en = sp_line_r.odd_row ? {{(CW_PER_LINE / 2) {1'b1}}, {(CW_PER_LINE / 2) {1'b0}}} :
          {{(CW_PER_LINE / 2) {1'b0}}, {(CW_PER_LINE / 2) {1'b1}}};
      o_sp_req.addr = sp_line_r.addr + line_addr_t'(sp_second_r);
      o_sp_req.wdata = sp_half_data;
    end
  end
  assign o_sp_valid   = sp_valid_r;

  // A line presented before its job was killed is still written, but it no
  // longer counts toward a request that has already been reported done. The
  // report is registered, because the scratchpad ready arrives late in the
  // cycle. Its slot stays live meanwhile, as the line is still pending there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
    end else begin
      line_valid_r <= sp_done && !i_ctx_abort[sp_line_r.ctx] && !i_q_kill[sp_line_r.qid];
    end
  end

  always_ff @(posedge i_clk) begin
    if (sp_done) begin
      line_slot_r <= sp_line_r.slot;
    end
  end

  assign o_line_valid = line_valid_r;
  assign o_line_slot  = line_slot_r;

  // Register the pops for the credits and line counts, because they follow
  // the scratchpad ready. A popped line is then counted for one more cycle
  // and its credit comes back one cycle later, which only delays idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_pop_r  <= 1'b0;
      flush_pop_r <= 1'b0;
      popped_r    <= 1'b0;
    end else begin
      join_pop_r  <= join_pop;
      flush_pop_r <= flush_pop;
      popped_r    <= flush_pop || join_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_pop || join_pop) begin
      popped_ctx_r <= pick.ctx;
      popped_qid_r <= pick.qid;
    end
  end

  // Count lines held in the buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_lines_r <= '0;
      q_lines_r   <= '0;
    end else begin
      logic [1:0] pushes;
      pushes = 2'(join_push) + 2'(flush_push);
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_lines_r[c] <= ctx_lines_r[c]
            + (s2_ctx_r == ctx_t'(c) ? LINE_CNT_W'(pushes) : '0)
            - LINE_CNT_W'(popped_r && popped_ctx_r == ctx_t'(c));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        q_lines_r[q] <= q_lines_r[q]
            + (s2_qid_r == qid_t'(q) ? LINE_CNT_W'(pushes) : '0)
            - LINE_CNT_W'(popped_r && popped_qid_r == qid_t'(q));
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_busy
    assign o_ctx_busy[c] = (s2_valid_r && s2_ctx_r == ctx_t'(c)) || ctx_lines_r[c] != '0
                           || (sp_valid_r && sp_line_r.ctx == ctx_t'(c));
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q_busy
    assign o_q_busy[q] = (s2_valid_r && s2_qid_r == qid_t'(q)) || q_lines_r[q] != '0
                         || (sp_valid_r && sp_line_r.qid == qid_t'(q))
                         || (ring_valid_r && ring_qid_r == qid_t'(q));
  end

  logic unused;
  assign unused = ^{join_ready_unused, flush_ready_unused, join_count, flush_count,
                    i_beat.entry.len, i_beat.entry.line_addr[0]};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_push |-> join_ready_unused);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_push |-> flush_ready_unused);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_credit_r <= CREDIT_W'(LINE_FIFO_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_credit_r <= CREDIT_W'(LINE_FIFO_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_take |-> o_credit_ok);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(
      o_sp_req
  ));
`endif

endmodule
