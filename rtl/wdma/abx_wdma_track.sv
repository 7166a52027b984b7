// Write engine tracker

module abx_wdma_track
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_dburst_valid,
    input  wr_dburst_t                   i_dburst,
    input  logic                         i_dburst_complete,
    output logic                         o_dburst_pop,
    input  logic                         i_cburst_valid,
    input  wr_cburst_t                   i_cburst,
    output logic                         o_cburst_pop,
    output logic                         o_aw_valid,
    input  logic                         i_aw_ready,
    output logic       [   AXI_ID_W-1:0] o_aw_id,
    output logic       [ADDR_LINE_W-1:0] o_aw_line,
    output logic       [            7:0] o_aw_len,
    output qid_t                         o_aw_user,
    output logic                         o_wq_valid,
    input  logic                         i_wq_ready,
    output wr_wq_t                       o_wq,
    input  logic                         i_b_valid,
    output logic                         o_b_ready,
    input  logic       [   AXI_ID_W-1:0] i_b_id,
    input  logic       [            1:0] i_b_resp,
    input  logic                         i_rb_accept,
    input  ctx_t                         i_rb_accept_ctx,
    input  logic                         i_created_valid,
    input  ctx_t                         i_created_ctx,
    input  qid_t                         i_created_qid,
    input  logic                         i_rb_end_valid,
    input  ctx_t                         i_rb_end_ctx,
    input  logic                         i_rb_end_job_last,
    input  logic                         i_cw_accept,
    input  qid_t                         i_cw_accept_qid,
    input  logic                         i_poison_valid,
    input  ctx_t                         i_poison_ctx,
    input  logic       [    NUM_CTX-1:0] i_ctx_abort,
    output logic                         o_cwr_valid,
    output cw_rsp_t                      o_cwr,
    output logic                         o_stored_valid,
    output ctx_t                         o_stored_ctx,
    output logic       [    NUM_CTX-1:0] o_ctx_idle,
    output logic       [ NUM_QUEUES-1:0] o_q_busy,
    output logic                         o_err_valid,
    output job_err_t                     o_err,
    output logic                         o_stray,
    output logic       [   AXI_ID_W-1:0] o_stray_id
);

  localparam int unsigned CTX_CNT_W = PEND_CNT_W;
  localparam int unsigned RB_CNT_W = 4;

  // Size checks
  if (WR_ENTRIES <= WR_CMPL_RESERVED) begin : g_check_entries
    $error("abx_wdma_track: AXI_MAX_WR must exceed the %0d entries kept for completions",
           WR_CMPL_RESERVED);
  end
  if (WR_QUEUE_CAP == 0 || WR_QUEUE_CAP > WR_D_LIMIT) begin : g_check_cap
    $error("abx_wdma_track: the per-queue cap %0d must lie between 1 and the D limit %0d",
           WR_QUEUE_CAP, WR_D_LIMIT);
  end

  // Entry flags
  logic     [       WR_ENTRIES-1:0]                 valid_r;
  logic     [       WR_ENTRIES-1:0]                 cw_r;
  logic     [       WR_ENTRIES-1:0]                 cw_last_r;
  qid_t     [       WR_ENTRIES-1:0]                 qid_r;
  ctx_t     [       WR_ENTRIES-1:0]                 ctx_r;
  logic     [       WR_ENTRIES-1:0][  CW_TAG_W-1:0] tag_r;

  // Per-ID order lists
  logic     [          NUM_IDS-1:0][  WENTRY_W-1:0] head_r;
  logic     [          NUM_IDS-1:0][  WENTRY_W-1:0] tail_r;
  logic     [          NUM_IDS-1:0][    WCNT_W-1:0] id_count_r;
  logic     [       WR_ENTRIES-1:0][  WENTRY_W-1:0] next_r;

  // Credits
  logic     [           WCNT_W-1:0]                 d_count_r;
  logic     [       NUM_QUEUES-1:0][    WCNT_W-1:0] q_d_count_r;

  // Per-context and per-queue work
  logic     [          NUM_CTX-1:0][ CTX_CNT_W-1:0] bursts_r;
  logic     [          NUM_CTX-1:0][  RB_CNT_W-1:0] blocks_r;
  logic     [          NUM_CTX-1:0]                 last_seen_r;
  logic     [          NUM_CTX-1:0]                 poison_sent_r;
  logic     [       NUM_QUEUES-1:0][PEND_CNT_W-1:0] q_pend_r;
  logic     [       NUM_QUEUES-1:0]                 cw_err_r;

  logic                                             free_any;
  logic     [         WENTRY_W-1:0]                 free_idx;
  logic     [       WR_ENTRIES-1:0]                 free_onehot;
  logic                                             d_ready;
  logic                                             d_dead;
  logic                                             cw_go;
  logic                                             d_go;
  logic                                             d_discard;
  logic                                             alloc;
  logic     [         ID_SEL_W-1:0]                 alloc_id;
  logic     [      ADDR_LINE_W-1:0]                 alloc_line;

  logic                                             b_known;
  logic     [         ID_SEL_W-1:0]                 b_sel;
  logic                                             b_empty;
  logic                                             b_take;
  logic                                             b_match;
  logic     [         WENTRY_W-1:0]                 b_idx;
  logic                                             s1_valid_r;
  logic     [         WENTRY_W-1:0]                 s1_idx_r;
  logic                                             s1_err_r;
  logic     [      ADDR_LINE_W-1:0]                 s1_line;
  logic                                             s1_cw;
  logic                                             s1_d;
  logic                                             stray_r;
  logic     [         AXI_ID_W-1:0]                 stray_id_r;

  logic                                             cwr_valid_r;
  cw_rsp_t                                          cwr_r;
  qid_t                                             cwr_queue_r;
  logic                                             write_err;
  logic                                             poison_push;
  logic                                             poison_valid;
  ctx_t                                             poison_ctx;
  logic                                             poison_pop;
  logic                                             poison_ready;
  logic     [$clog2(NUM_CTX+1)-1:0]                 poison_count;
  logic                                             err_valid_r;
  job_err_t                                         err_r;

  logic     [          NUM_CTX-1:0]                 store_ready;
  logic     [          NUM_CTX-1:0]                 store_onehot;
  logic                                             store_any;
  logic     [            CTX_W-1:0]                 store_idx;
  logic                                             stored_valid_r;
  ctx_t                                             stored_ctx_r;

  abx_prio_enc #(
      .N(WR_ENTRIES)
  ) u_free (
      .i_req   (~valid_r),
      .o_valid (free_any),
      .o_idx   (free_idx),
      .o_onehot(free_onehot)
  );

  // Completion bursts first, D bursts within their credits and cap
  assign d_ready = i_dburst_valid && i_dburst_complete;
  assign d_dead = i_ctx_abort[i_dburst.ctx];
  assign cw_go = i_cburst_valid && i_aw_ready && i_wq_ready && free_any;
  assign d_go = d_ready && !d_dead && !i_cburst_valid && i_aw_ready && i_wq_ready && free_any
                && d_count_r < WCNT_W'(WR_D_LIMIT)
                && q_d_count_r[i_dburst.qid] < WCNT_W'(WR_QUEUE_CAP);
  // A burst of an aborted job that never got its AW frees its W data unsent
  assign d_discard = d_ready && d_dead && i_wq_ready && !cw_go;
  assign alloc = cw_go || d_go;
  assign o_cburst_pop = cw_go;
  assign o_dburst_pop = d_go || d_discard;

  always_comb begin
    if (cw_go) begin
      alloc_id   = ID_SEL_W'(i_cburst.qid);
      alloc_line = i_cburst.line_addr;
      o_aw_len   = 8'(i_cburst.beats - 1'b1);
      o_aw_user  = i_cburst.qid;
      o_wq.kind  = WQ_CW;
      o_wq.ctx   = '0;
      o_wq.beats = BURST_W'(i_cburst.beats);
    end else begin
      alloc_id   = ID_SEL_W'(OPERAND_ID_BASE) + ID_SEL_W'(i_dburst.qid);
      alloc_line = i_dburst.line_addr;
      o_aw_len   = 8'(i_dburst.beats - 1'b1);
      o_aw_user  = i_dburst.qid;
      o_wq.kind  = d_discard ? WQ_DISCARD : WQ_D;
      o_wq.ctx   = i_dburst.ctx;
      o_wq.beats = i_dburst.beats;
    end
  end

  assign o_aw_valid = alloc;
  assign o_aw_id = AXI_ID_W'(alloc_id);
  assign o_aw_line = alloc_line;
  assign o_wq_valid = alloc || d_discard;

  abx_ram_1r1w #(
      .WIDTH(ADDR_LINE_W),
      .DEPTH(WR_ENTRIES)
  ) u_addr_ram (
      .i_clk  (i_clk),
      .i_we   (alloc),
      .i_waddr(free_idx),
      .i_wdata(alloc_line),
      .i_re   (b_match),
      .i_raddr(b_idx),
      .o_rdata(s1_line)
  );

  // Match a B response to the head of its ID
  assign b_known = int'(i_b_id) < NUM_IDS;
  assign b_sel = ID_SEL_W'(i_b_id);
  assign b_empty = !b_known || id_count_r[b_sel] == '0;
  assign o_b_ready = 1'b1;
  assign b_take = i_b_valid;
  assign b_match = b_take && !b_empty;
  assign b_idx = head_r[b_sel];

  assign s1_cw = s1_valid_r && cw_r[s1_idx_r];
  assign s1_d = s1_valid_r && !cw_r[s1_idx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      id_count_r <= '0;
      s1_valid_r <= 1'b0;
      stray_r <= 1'b0;
      stray_id_r <= '0;
    end else begin
      if (s1_valid_r) begin
        valid_r[s1_idx_r] <= 1'b0;
      end
      if (alloc) begin
        valid_r[free_idx] <= 1'b1;
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        logic push;
        logic pop;
        push = alloc && alloc_id == ID_SEL_W'(id);
        pop  = b_match && b_sel == ID_SEL_W'(id);
        id_count_r[id] <= id_count_r[id] + WCNT_W'(push) - WCNT_W'(pop);
      end
      s1_valid_r <= b_match;
      stray_r <= b_take && b_empty;
      stray_id_r <= i_b_id;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      logic push;
      logic pop;
      push = alloc && alloc_id == ID_SEL_W'(id);
      pop  = b_match && b_sel == ID_SEL_W'(id);
      if (push) begin
        tail_r[id] <= free_idx;
        if (id_count_r[id] == '0 || (pop && id_count_r[id] == WCNT_W'(1))) begin
          head_r[id] <= free_idx;
        end else begin
          next_r[tail_r[id]] <= free_idx;
        end
      end
      if (pop && id_count_r[id] != WCNT_W'(1)) begin
        head_r[id] <= next_r[head_r[id]];
      end
    end
    if (alloc) begin
      cw_r[free_idx] <= cw_go;
      cw_last_r[free_idx] <= i_cburst.last;
      qid_r[free_idx] <= cw_go ? i_cburst.qid : i_dburst.qid;
      ctx_r[free_idx] <= i_dburst.ctx;
      tag_r[free_idx] <= i_cburst.tag;
    end
    if (b_match) begin
      s1_idx_r <= b_idx;
      s1_err_r <= i_b_resp[1];
    end
  end

  // Answer a completion write after its last burst, with any error of its bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_err_r <= '0;
      cwr_valid_r <= 1'b0;
    end else begin
      cwr_valid_r <= s1_cw && cw_last_r[s1_idx_r];
      if (s1_cw) begin
        cw_err_r[qid_r[s1_idx_r]] <= !cw_last_r[s1_idx_r]
                                     && (cw_err_r[qid_r[s1_idx_r]] || s1_err_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_cw) begin
      cwr_r.tag <= tag_r[s1_idx_r];
      cwr_r.err <= cw_err_r[qid_r[s1_idx_r]] || s1_err_r;
    end
  end

  assign o_cwr_valid = cwr_valid_r;
  assign o_cwr = cwr_r;

  // Credits held by D bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_count_r   <= '0;
      q_d_count_r <= '0;
    end else begin
      d_count_r <= d_count_r + WCNT_W'(d_go) - WCNT_W'(s1_d);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        q_d_count_r[q] <= q_d_count_r[q] + WCNT_W'(d_go && i_dburst.qid == qid_t'(q))
                          - WCNT_W'(s1_d && qid_r[s1_idx_r] == qid_t'(q));
      end
    end
  end

  // Count each context's row blocks and bursts until they are done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r <= '0;
      blocks_r <= '0;
      last_seen_r <= '0;
      q_pend_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic add;
        logic sub_b;
        logic sub_d;
        add   = i_created_valid && i_created_ctx == ctx_t'(c);
        sub_b = s1_d && ctx_r[s1_idx_r] == ctx_t'(c);
        sub_d = d_discard && i_dburst.ctx == ctx_t'(c);
        bursts_r[c] <= bursts_r[c] + CTX_CNT_W'(add) - CTX_CNT_W'(sub_b) - CTX_CNT_W'(sub_d);
        blocks_r[c] <= blocks_r[c] + RB_CNT_W'(i_rb_accept && i_rb_accept_ctx == ctx_t'(c))
                       - RB_CNT_W'(i_rb_end_valid && i_rb_end_ctx == ctx_t'(c));
        if (i_ctx_abort[c] || store_onehot[c]) begin
          last_seen_r[c] <= 1'b0;
        end else if (i_rb_end_valid && i_rb_end_ctx == ctx_t'(c) && i_rb_end_job_last) begin
          last_seen_r[c] <= 1'b1;
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic add_d;
        logic add_cw;
        logic sub_b;
        logic sub_cw;
        logic sub_d;
        add_d  = i_created_valid && i_created_qid == qid_t'(q);
        add_cw = i_cw_accept && i_cw_accept_qid == qid_t'(q);
        sub_b  = s1_d && qid_r[s1_idx_r] == qid_t'(q);
        sub_cw = cwr_valid_r && cwr_queue_r == qid_t'(q);
        sub_d  = d_discard && i_dburst.qid == qid_t'(q);
        q_pend_r[q] <= q_pend_r[q] + PEND_CNT_W'(add_d) + PEND_CNT_W'(add_cw)
                       - PEND_CNT_W'(sub_b) - PEND_CNT_W'(sub_cw) - PEND_CNT_W'(sub_d);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_cw) begin
      cwr_queue_r <= qid_r[s1_idx_r];
    end
  end

  // Report a job stored once its last row block has every B response
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_store
    assign store_ready[c] = last_seen_r[c] && bursts_r[c] == '0 && !i_ctx_abort[c];
    assign o_ctx_idle[c]  = bursts_r[c] == '0 && blocks_r[c] == '0;
  end

  abx_prio_enc #(
      .N(NUM_CTX)
  ) u_store (
      .i_req   (store_ready),
      .o_valid (store_any),
      .o_idx   (store_idx),
      .o_onehot(store_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_valid_r <= 1'b0;
    end else begin
      stored_valid_r <= store_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_any) begin
      stored_ctx_r <= ctx_t'(store_idx);
    end
  end

  assign o_stored_valid = stored_valid_r;
  assign o_stored_ctx   = stored_ctx_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q_busy
    assign o_q_busy[q] = q_pend_r[q] != '0;
  end

  // Write errors go out at once, poison reports wait for a free cycle
  assign write_err   = s1_d && s1_err_r && !i_ctx_abort[ctx_r[s1_idx_r]];
  assign poison_push = i_poison_valid && !poison_sent_r[i_poison_ctx];
  assign poison_pop  = poison_valid && !write_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_sent_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_abort[c]) begin
          poison_sent_r[c] <= 1'b0;
        end else if (poison_push && i_poison_ctx == ctx_t'(c)) begin
          poison_sent_r[c] <= 1'b1;
        end
      end
    end
  end

  abx_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(NUM_CTX)
  ) u_poison_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(poison_push),
      .o_ready(poison_ready),
      .i_data (i_poison_ctx),
      .o_valid(poison_valid),
      .i_ready(poison_pop),
      .o_data (poison_ctx),
      .o_count(poison_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= write_err || poison_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_err) begin
      err_r.ctx <= ctx_r[s1_idx_r];
      err_r.code <= ST_WRITE_ERROR;
      err_r.detail <= WR_DETAIL_D;
      err_r.addr <= {s1_line, LINE_SHIFT'(0)};
    end else if (poison_valid) begin
      err_r.ctx <= poison_ctx;
      err_r.code <= ST_POISON;
      err_r.detail <= 8'd0;
      err_r.addr <= '0;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_stray = stray_r;
  assign o_stray_id = stray_id_r;

  // Only the error bit of BRESP matters, EXOKAY counts as OKAY
  logic unused;
  assign unused = ^{free_onehot, i_b_resp[0], poison_count};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> i_aw_ready && !valid_r[free_idx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> valid_r[s1_idx_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_count_r <= WCNT_W'(WR_D_LIMIT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poison_push |-> poison_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cw_go && d_go));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc && d_discard));
`endif

endmodule
