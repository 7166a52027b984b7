// Read engine tracker

module abx_rdma_track
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_rdma_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_ring_valid,
    output logic                                       o_ring_ready,
    input  ring_rd_req_t                               i_ring_req,
    input  logic         [ NUM_QUEUES-1:0]             i_burst_valid,
    output logic         [ NUM_QUEUES-1:0]             o_burst_ready,
    input  rd_burst_t    [ NUM_QUEUES-1:0]             i_burst,
    input  logic         [   RD_SLOTS-1:0]             i_slot_live,
    output logic                                       o_issue_valid,
    output logic         [     SLOT_W-1:0]             o_issue_slot,
    output logic         [    BEATS_W-1:0]             o_issue_lines,
    output logic         [ NUM_QUEUES-1:0]             o_last_valid,
    output logic         [ NUM_QUEUES-1:0][SLOT_W-1:0] o_last_slot,
    output logic                                       o_ar_valid,
    input  logic                                       i_ar_ready,
    output logic         [   AXI_ID_W-1:0]             o_ar_id,
    output logic         [ADDR_LINE_W-1:0]             o_ar_line,
    output logic         [            7:0]             o_ar_len,
    output qid_t                                       o_ar_user,
    output logic         [    ENTRY_W-1:0]             o_ar_entry,
    input  logic                                       i_ar_load,
    input  logic                                       i_ar_load_skid,
    input  logic         [    ENTRY_W-1:0]             i_ar_load_entry,
    output logic         [    NUM_CTX-1:0]             o_ctx_read_shown,
    input  logic                                       i_r_valid,
    output logic                                       o_r_ready,
    input  logic         [   AXI_ID_W-1:0]             i_r_id,
    input  line_t                                      i_r_data,
    input  logic         [            1:0]             i_r_resp,
    input  logic                                       i_r_last,
    input  logic                                       i_credit_ok,
    output logic                                       o_credit_take,
    output logic                                       o_beat_valid,
    output rd_beat_t                                   o_beat,
    input  logic         [    NUM_CTX-1:0]             i_ctx_abort,
    input  logic         [ NUM_QUEUES-1:0]             i_q_kill,
    input  logic         [    NUM_CTX-1:0]             i_ring_abort,
    input  logic         [ NUM_QUEUES-1:0]             i_ring_kill,
    output logic         [ NUM_QUEUES-1:0]             o_q_entries,
    output logic                                       o_stray,
    output logic         [   AXI_ID_W-1:0]             o_stray_id
);

  // Size checks
  if (RD_ENTRIES <= RD_RING_RESERVED) begin : g_check_entries
    $error("abx_rdma_track: AXI_MAX_RD must exceed the %0d entries kept for ring reads",
           RD_RING_RESERVED);
  end
  if (RD_QUEUE_CAP == 0 || RD_QUEUE_CAP > RD_OPERAND_LIMIT) begin : g_check_cap
    $error("abx_rdma_track: the per-queue cap %0d must lie between 1 and the operand limit %0d",
           RD_QUEUE_CAP, RD_OPERAND_LIMIT);
  end

  // Entry flags
  logic [ RD_ENTRIES-1:0]                  valid_r;
  logic [ RD_ENTRIES-1:0]                  dead_r;
  logic [ RD_ENTRIES-1:0]                  ring_r;
  logic [ RD_ENTRIES-1:0]                  walk_r;
  qid_t [ RD_ENTRIES-1:0]                  qid_r;
  ctx_t [ RD_ENTRIES-1:0]                  ctx_r;

  // Per-ID order lists
  logic [    NUM_IDS-1:0][    ENTRY_W-1:0] head_r;
  logic [    NUM_IDS-1:0][    ENTRY_W-1:0] tail_r;
  logic [    NUM_IDS-1:0][ENTRY_CNT_W-1:0] id_count_r;
  logic [ RD_ENTRIES-1:0][    ENTRY_W-1:0] next_r;
  logic [    NUM_IDS-1:0][            7:0] beat_r;

  // Occupancy
  logic [ENTRY_CNT_W-1:0]                  operand_count_r;
  logic [ NUM_QUEUES-1:0][ENTRY_CNT_W-1:0] q_operand_count_r;
  logic [ NUM_QUEUES-1:0][ENTRY_CNT_W-1:0] q_count_r;

  logic                                    free_any;
  logic [    ENTRY_W-1:0]                  free_idx;
  logic [ RD_ENTRIES-1:0]                  free_onehot;
  localparam int unsigned QUEUE_IDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  logic      [ NUM_QUEUES-1:0]              burst_dead;
  logic      [ NUM_QUEUES-1:0]              q_dead_operand;
  logic      [ NUM_QUEUES-1:0]              q_dead_entry;
  logic      [ NUM_QUEUES-1:0][NUM_CTX-1:0] q_ctx_entry;
  logic      [ NUM_QUEUES-1:0]              q_dead_entry_r;
  logic      [ NUM_QUEUES-1:0][NUM_CTX-1:0] q_ctx_entry_r;
  logic      [    NUM_CTX-1:0]              abort_r;
  logic      [ NUM_QUEUES-1:0]              kill_r;
  logic                                     new_operand_r;
  qid_t                                     new_qid_r;
  ctx_t                                     new_ctx_r;
  logic      [ NUM_QUEUES-1:0]              q_fence;
  qid_t      [    NUM_CTX-1:0]              ctx_qid_r;
  logic                                     ring_walk;
  ctx_t                                     ring_ctx;
  logic                                     ring_dead;
  logic      [ NUM_QUEUES-1:0]              burst_want;
  logic      [ NUM_QUEUES-1:0]              burst_grant;
  logic      [QUEUE_IDX_W-1:0]              burst_idx;
  logic                                     burst_any;
  rd_burst_t                                burst;
  logic                                     ring_go;
  logic                                     burst_go;
  logic                                     alloc;
  logic      [   ID_SEL_W-1:0]              alloc_id;
  qid_t                                     alloc_qid;
  rd_entry_t                                alloc_entry;

  logic                                     r_known_id;
  logic      [   ID_SEL_W-1:0]              r_sel;
  logic                                     r_empty;
  logic                                     r_operand;
  logic                                     r_match;
  logic                                     r_take;
  logic      [    ENTRY_W-1:0]              r_idx;

  logic                                     s1_valid_r;
  logic      [    ENTRY_W-1:0]              s1_idx_r;
  logic      [   ID_SEL_W-1:0]              s1_id_r;
  logic      [            7:0]              s1_beat_r;
  logic                                     s1_last_r;
  logic                                     s1_err_r;
  line_t                                    s1_data_r;
  rd_entry_t                                s1_entry;
  logic                                     s1_retire;
  logic                                     stray_r;
  logic      [   AXI_ID_W-1:0]              stray_id_r;

  logic                                     load_operand;
  ctx_t                                     load_ctx;
  logic      [    NUM_CTX-1:0]              read_shown_r;

  // Pick the lowest free entry
  abx_prio_enc #(
      .N(RD_ENTRIES)
  ) u_free (
      .i_req   (~valid_r),
      .o_valid (free_any),
      .o_idx   (free_idx),
      .o_onehot(free_onehot)
  );

  // Remember the queue of each context's operand reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_qid_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_burst_valid[q]) begin
          ctx_qid_r[i_burst[q].ctx] <= qid_t'(q);
        end
      end
    end
  end

  // Fence a queue while one of its jobs is aborted and until its dead reads are back.
  // The entries are gathered per queue and context and registered, so that the
  // gather over every entry stays off the arbiter path and the abort only passes a
  // short AND-OR. The gather is then one cycle old. The entry allocated in that
  // cycle is added back, and an abort or kill of that cycle fences as the dead
  // flags it set would. An entry retired in that cycle fences one cycle longer.
  always_comb begin
    q_dead_entry = '0;
    q_ctx_entry  = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      if (valid_r[e] && !ring_r[e]) begin
        q_ctx_entry[qid_r[e]][ctx_r[e]] = 1'b1;
        if (dead_r[e]) begin
          q_dead_entry[qid_r[e]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_dead_entry_r <= '0;
      q_ctx_entry_r <= '0;
      abort_r <= '0;
      kill_r <= '0;
      new_operand_r <= 1'b0;
      new_qid_r <= '0;
      new_ctx_r <= '0;
    end else begin
      q_dead_entry_r <= q_dead_entry;
      q_ctx_entry_r <= q_ctx_entry;
      abort_r <= i_ctx_abort;
      kill_r <= i_q_kill;
      new_operand_r <= burst_go;
      new_qid_r <= burst.qid;
      new_ctx_r <= burst.ctx;
    end
  end

  always_comb begin
    q_fence = kill_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_dead_operand[q] = q_dead_entry_r[q] || (q_ctx_entry_r[q] & (i_ctx_abort | abort_r)) != '0;
    end
    if (new_operand_r && i_ctx_abort[new_ctx_r]) begin
      q_fence[new_qid_r] = 1'b1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ctx_abort[c]) begin
        q_fence[ctx_qid_r[c]] = 1'b1;
      end
    end
    q_fence = q_fence | q_dead_operand;
  end

  // Ring reads first, then one queue's burst within its share and cap. A queue's
  // operand reads wait while an aborted job of the queue holds its context, which
  // it does until its writes have their B responses, and while its dead reads are out.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_burst
    assign burst_dead[q] = i_burst[q].drop || !i_slot_live[i_burst[q].slot]
                           || i_ctx_abort[i_burst[q].ctx] || i_q_kill[i_burst[q].qid];
    assign burst_want[q] = i_burst_valid[q] && !burst_dead[q] && !q_fence[q]
                           && operand_count_r < ENTRY_CNT_W'(RD_OPERAND_LIMIT)
                           && q_operand_count_r[q] < ENTRY_CNT_W'(RD_QUEUE_CAP);
    assign o_burst_ready[q] = burst_dead[q] || (burst_grant[q] && burst_go);
    assign o_last_valid[q] = i_burst_valid[q] && o_burst_ready[q] && i_burst[q].req_last;
    assign o_last_slot[q] = i_burst[q].slot;
  end

  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (burst_want),
      .i_accept   (burst_go),
      .o_grant    (burst_grant),
      .o_grant_idx(burst_idx),
      .o_valid    (burst_any)
  );

  assign burst = i_burst[burst_idx];
  assign o_ring_ready = i_ar_ready && free_any;
  assign ring_go = i_ring_valid && o_ring_ready;
  assign burst_go = burst_any && !i_ring_valid && i_ar_ready && free_any;
  assign alloc = ring_go || burst_go;

  // A chain read of a context dies with the context, so that its response never
  // reaches a later job that reuses the context number. The read takes the abort and
  // kill straight from the port: the registered levels still hold a context released
  // in the cycle before, and a new job's first read may already come in this cycle.
  assign ring_walk = !i_ring_req.tag[RING_TAG_W-1];
  assign ring_ctx = i_ring_req.tag[CTX_W-1:0];
  assign ring_dead = i_ring_kill[i_ring_req.qid] || (ring_walk && i_ring_abort[ring_ctx]);

  assign o_issue_valid = burst_go;
  assign o_issue_slot = burst.slot;
  assign o_issue_lines = burst.lines;

  // Build the new entry and its AR
  always_comb begin
    alloc_entry = '0;
    if (ring_go) begin
      alloc_qid = i_ring_req.qid;
      alloc_id = ID_SEL_W'(i_ring_req.qid);
      alloc_entry.tag = i_ring_req.tag;
      alloc_entry.line_addr = ADDR_LINE_W'(i_ring_req.addr >> LINE_SHIFT)
                              & ~ADDR_LINE_W'(RING_BEATS - 1);
      alloc_entry.len = 8'(RING_BEATS - 1);
    end else begin
      alloc_qid = burst.qid;
      alloc_id = ID_SEL_W'(OPERAND_ID_BASE) + ID_SEL_W'(burst.qid);
      alloc_entry.slot = burst.slot;
      alloc_entry.kind = burst.kind;
      alloc_entry.line_addr = burst.line_addr;
      alloc_entry.len = 8'(burst.beats - 1'b1);
      alloc_entry.seg_first = burst.seg_first;
      alloc_entry.seg_last = burst.seg_last;
      alloc_entry.extra = burst.extra;
      alloc_entry.off = burst.off;
      alloc_entry.tail = burst.tail;
      alloc_entry.line0 = burst.line0;
      alloc_entry.pair_rows = burst.pair_rows;
      alloc_entry.odd_row = burst.odd_row;
    end
  end

  assign o_ar_valid = alloc;
  assign o_ar_id = AXI_ID_W'(alloc_id);
  assign o_ar_line = alloc_entry.line_addr;
  assign o_ar_len = alloc_entry.len;
  assign o_ar_user = alloc_qid;
  assign o_ar_entry = free_idx;

  // Report a live operand read in the cycle it first shows at the port. The AR comes either
  // straight from this cycle's burst or from the skid entry of the output register, whose
  // entry flags then tell whether its job was stopped in the meantime.
  always_comb begin
    if (i_ar_load_skid) begin
      load_operand = valid_r[i_ar_load_entry] && !ring_r[i_ar_load_entry] &&
          !dead_r[i_ar_load_entry] && !i_ctx_abort[ctx_r[i_ar_load_entry]] &&
          !i_q_kill[qid_r[i_ar_load_entry]];
      load_ctx = ctx_r[i_ar_load_entry];
    end else begin
      load_operand = burst_go;
      load_ctx = burst.ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_shown_r <= '0;
    end else begin
      read_shown_r <= '0;
      if (i_ar_load && load_operand) begin
        read_shown_r[load_ctx] <= 1'b1;
      end
    end
  end

  assign o_ctx_read_shown = read_shown_r;

  // Match an R beat to the head of its ID
  assign r_known_id = int'(i_r_id) < NUM_IDS;
  assign r_sel = ID_SEL_W'(i_r_id);
  assign r_empty = !r_known_id || id_count_r[r_sel] == '0;
  assign r_operand = r_sel >= ID_SEL_W'(OPERAND_ID_BASE);
  assign o_r_ready = r_empty || !r_operand || i_credit_ok;
  assign r_take = i_r_valid && o_r_ready;
  assign r_match = r_take && !r_empty;
  assign r_idx = head_r[r_sel];
  assign o_credit_take = r_match && r_operand;

  abx_ram_1r1w #(
      .WIDTH($bits(rd_entry_t)),
      .DEPTH(RD_ENTRIES)
  ) u_entry_ram (
      .i_clk  (i_clk),
      .i_we   (alloc),
      .i_waddr(free_idx),
      .i_wdata(alloc_entry),
      .i_re   (r_match),
      .i_raddr(r_idx),
      .o_rdata(s1_entry)
  );

  // Retire an entry with its last beat
  assign s1_retire = s1_valid_r && s1_last_r;

  // Entry flags and lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dead_r <= '0;
      id_count_r <= '0;
      beat_r <= '0;
      s1_valid_r <= 1'b0;
      stray_r <= 1'b0;
      stray_id_r <= '0;
    end else begin
      for (int e = 0; e < RD_ENTRIES; e++) begin
        if (valid_r[e] && (i_q_kill[qid_r[e]] || (!ring_r[e] || walk_r[e]) &&
                           i_ctx_abort[ctx_r[e]])) begin
          dead_r[e] <= 1'b1;
        end
      end
      if (s1_retire) begin
        valid_r[s1_idx_r] <= 1'b0;
      end
      if (alloc) begin
        valid_r[free_idx] <= 1'b1;
        dead_r[free_idx]  <= ring_go && ring_dead;
      end

      // Append the new entry, drop the finished head
      for (int id = 0; id < NUM_IDS; id++) begin
        logic push;
        logic pop;
        push = alloc && alloc_id == ID_SEL_W'(id);
        pop  = r_match && i_r_last && r_sel == ID_SEL_W'(id);
        id_count_r[id] <= id_count_r[id] + ENTRY_CNT_W'(push) - ENTRY_CNT_W'(pop);
      end
      if (r_match) begin
        beat_r[r_sel] <= i_r_last ? 8'd0 : beat_r[r_sel] + 8'd1;
      end

      s1_valid_r <= r_match;
      stray_r <= r_take && r_empty;
      stray_id_r <= i_r_id;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < NUM_IDS; id++) begin
      logic push;
      logic pop;
      push = alloc && alloc_id == ID_SEL_W'(id);
      pop  = r_match && i_r_last && r_sel == ID_SEL_W'(id);
      if (push) begin
        tail_r[id] <= free_idx;
        if (id_count_r[id] == '0 || (pop && id_count_r[id] == ENTRY_CNT_W'(1))) begin
          head_r[id] <= free_idx;
        end else begin
          next_r[tail_r[id]] <= free_idx;
        end
      end
      if (pop && id_count_r[id] != ENTRY_CNT_W'(1)) begin
        head_r[id] <= next_r[head_r[id]];
      end
    end
    if (alloc) begin
      ring_r[free_idx] <= ring_go;
      walk_r[free_idx] <= ring_go && ring_walk;
      qid_r[free_idx]  <= alloc_qid;
      ctx_r[free_idx]  <= ring_go ? ring_ctx : burst.ctx;
    end
    if (r_match) begin
      s1_idx_r  <= r_idx;
      s1_id_r   <= r_sel;
      s1_beat_r <= beat_r[r_sel];
      s1_last_r <= i_r_last;
      s1_err_r  <= i_r_resp[1];
      s1_data_r <= i_r_data;
    end
  end

  // Occupancy counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_count_r <= '0;
      q_operand_count_r <= '0;
      q_count_r <= '0;
    end else begin
      logic retire_operand;
      retire_operand = s1_retire && !ring_r[s1_idx_r];
      operand_count_r <= operand_count_r + ENTRY_CNT_W'(burst_go) - ENTRY_CNT_W'(retire_operand);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic add_operand;
        logic sub_operand;
        logic add_any;
        logic sub_any;
        add_operand = burst_go && burst.qid == qid_t'(q);
        sub_operand = retire_operand && qid_r[s1_idx_r] == qid_t'(q);
        add_any = alloc && alloc_qid == qid_t'(q);
        sub_any = s1_retire && qid_r[s1_idx_r] == qid_t'(q);
        q_operand_count_r[q] <= q_operand_count_r[q] + ENTRY_CNT_W'(add_operand)
                                - ENTRY_CNT_W'(sub_operand);
        q_count_r[q] <= q_count_r[q] + ENTRY_CNT_W'(add_any) - ENTRY_CNT_W'(sub_any);
      end
    end
  end

  // Hand the matched beat on
  always_comb begin
    o_beat = '0;
    o_beat.ring = ring_r[s1_idx_r];
    o_beat.dead = dead_r[s1_idx_r] || i_q_kill[qid_r[s1_idx_r]]
                  || ((!ring_r[s1_idx_r] || walk_r[s1_idx_r]) && i_ctx_abort[ctx_r[s1_idx_r]]);
    o_beat.id = s1_id_r;
    o_beat.qid = qid_r[s1_idx_r];
    o_beat.ctx = ctx_r[s1_idx_r];
    o_beat.entry = s1_entry;
    o_beat.beat = s1_beat_r;
    o_beat.last = s1_last_r;
    o_beat.err = s1_err_r;
    o_beat.data = s1_data_r;
  end

  assign o_beat_valid = s1_valid_r;

  // Only the error bit of RRESP matters, EXOKAY counts as OKAY
  logic unused;
  assign unused = ^{free_onehot, i_r_resp[0], burst.drop, burst.req_last};
  assign o_stray = stray_r;
  assign o_stray_id = stray_id_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q_entries
    assign o_q_entries[q] = q_count_r[q] != '0;
  end

`ifndef SYNTHESIS
  logic [ENTRY_CNT_W-1:0] valid_count;
  always_comb begin
    valid_count = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      valid_count = valid_count + ENTRY_CNT_W'(valid_r[e]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> i_ar_ready && !valid_r[free_idx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> valid_r[s1_idx_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> s1_beat_r <= s1_entry.len && (s1_last_r == (s1_beat_r == s1_entry.len)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    operand_count_r <= ENTRY_CNT_W'(RD_OPERAND_LIMIT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count <= ENTRY_CNT_W'(RD_ENTRIES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_go |-> !q_fence[burst.qid]);

  // The fence from the registered gather covers the one from this cycle's entries
  logic [NUM_QUEUES-1:0] exact_dead;
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      exact_dead[q] = q_dead_entry[q] || (q_ctx_entry[q] & i_ctx_abort) != '0;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (exact_dead & ~q_fence) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_valid && !o_ring_ready |=> i_ring_valid && $stable(
      i_ring_req
  ));

  // The output register loads this cycle's AR or an entry still waiting for its AR handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_load && !i_ar_load_skid |-> alloc);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_load && i_ar_load_skid |-> valid_r[i_ar_load_entry]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ctx_read_shown));
`endif

endmodule
