// Read engine load slots

module abx_rdma_slots
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_rdma_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_ld_valid,
    output logic                                 o_ld_ready,
    input  ld_req_t                              i_ld,
    output logic                                 o_ld_done_valid,
    output logic    [  LD_TAG_W-1:0]             o_ld_done_tag,
    input  logic    [NUM_QUEUES-1:0]             i_gen_idle,
    output logic    [NUM_QUEUES-1:0]             o_req_valid,
    output rd_req_t                              o_req,
    input  logic                                 i_issue_valid,
    input  logic    [    SLOT_W-1:0]             i_issue_slot,
    input  logic    [   BEATS_W-1:0]             i_issue_lines,
    input  logic    [NUM_QUEUES-1:0]             i_last_valid,
    input  logic    [NUM_QUEUES-1:0][SLOT_W-1:0] i_last_slot,
    input  logic                                 i_line_valid,
    input  logic    [    SLOT_W-1:0]             i_line_slot,
    input  logic    [   NUM_CTX-1:0]             i_ctx_abort,
    input  logic    [NUM_QUEUES-1:0]             i_q_kill,
    output logic    [  RD_SLOTS-1:0]             o_slot_live,
    output logic    [   NUM_CTX-1:0]             o_ctx_live
);

  localparam int unsigned SLOT_CNT_W = SLOT_W + 1;
  localparam int unsigned QUEUE_IDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  if (RD_SLOTS < 2) begin : g_check_slots
    $error("abx_rdma_slots: RD_LOAD_SLOTS must be at least 2");
  end

  // Slot state
  logic                                      open_r;
  logic    [   RD_SLOTS-1:0]                 busy_r;
  logic    [   RD_SLOTS-1:0]                 live_r;
  logic    [   RD_SLOTS-1:0]                 in_gen_r;
  logic    [   RD_SLOTS-1:0]                 done_pend_r;
  logic    [   RD_SLOTS-1:0][    PEND_W-1:0] pending_r;
  logic    [   RD_SLOTS-1:0][  LD_TAG_W-1:0] tag_r;
  ctx_t    [   RD_SLOTS-1:0]                 ctx_r;
  qid_t    [   RD_SLOTS-1:0]                 qid_r;

  // Waiting requests of each queue, oldest first
  logic    [ NUM_QUEUES-1:0][    SLOT_W-1:0] head_r;
  logic    [ NUM_QUEUES-1:0][    SLOT_W-1:0] tail_r;
  logic    [ NUM_QUEUES-1:0][SLOT_CNT_W-1:0] count_r;
  logic    [   RD_SLOTS-1:0][    SLOT_W-1:0] next_r;
  logic    [ NUM_QUEUES-1:0]                 sent_r;
  logic    [     SLOT_W-1:0]                 sent_slot_r;

  logic                                      free_any;
  logic    [     SLOT_W-1:0]                 free_idx;
  logic    [   RD_SLOTS-1:0]                 free_onehot;
  logic                                      accept;
  rd_req_t                                   ram_in;
  rd_req_t                                   ram_out;
  logic    [ NUM_QUEUES-1:0]                 want;
  logic    [ NUM_QUEUES-1:0]                 grant;
  logic    [QUEUE_IDX_W-1:0]                 grant_idx;
  logic                                      grant_any;
  logic    [     SLOT_W-1:0]                 grant_slot;
  logic    [   RD_SLOTS-1:0]                 kill_hit;
  logic    [   RD_SLOTS-1:0]                 complete;
  logic    [   RD_SLOTS-1:0]                 report_onehot;
  logic    [     SLOT_W-1:0]                 report_idx;
  logic                                      report_any;
  logic                                      done_valid_r;
  logic    [   LD_TAG_W-1:0]                 done_tag_r;

  // Pick the lowest free slot, closed while in reset
  abx_prio_enc #(
      .N(RD_SLOTS)
  ) u_free (
      .i_req   (~busy_r),
      .o_valid (free_any),
      .o_idx   (free_idx),
      .o_onehot(free_onehot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= 1'b1;
    end
  end

  assign o_ld_ready = open_r && free_any;
  assign accept = i_ld_valid && o_ld_ready;

  // Keep the request parameters
  always_comb begin
    ram_in = '0;
    ram_in.slot = free_idx;
    ram_in.ctx = i_ld.ctx;
    ram_in.qid = i_ld.qid;
    ram_in.kind = i_ld.kind;
    ram_in.addr = i_ld.addr;
    ram_in.stride = i_ld.stride;
    ram_in.row_bytes = i_ld.row_bytes;
    ram_in.rows = i_ld.rows;
    ram_in.dst = i_ld.dst;
    ram_in.dst_pitch = i_ld.dst_pitch;
    ram_in.pair_rows = i_ld.pair_rows;
  end

  abx_ram_1r1w #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(RD_SLOTS)
  ) u_req_ram (
      .i_clk  (i_clk),
      .i_we   (accept),
      .i_waddr(free_idx),
      .i_wdata(ram_in),
      .i_re   (grant_any),
      .i_raddr(grant_slot),
      .o_rdata(ram_out)
  );

  // Hand the oldest request of a queue to its idle generator
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_want
    assign want[q] = count_r[q] != '0 && i_gen_idle[q] && !sent_r[q];
  end

  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (want),
      .i_accept   (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_any)
  );

  assign grant_slot = head_r[grant_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      sent_r  <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic push;
        push = accept && i_ld.qid == qid_t'(q);
        count_r[q] <= count_r[q] + SLOT_CNT_W'(push) - SLOT_CNT_W'(grant[q]);
      end
      sent_r <= grant;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic push;
      push = accept && i_ld.qid == qid_t'(q);
      if (push) begin
        tail_r[q] <= free_idx;
        if (count_r[q] == '0 || (grant[q] && count_r[q] == SLOT_CNT_W'(1))) begin
          head_r[q] <= free_idx;
        end else begin
          next_r[tail_r[q]] <= free_idx;
        end
      end
      if (grant[q] && count_r[q] != SLOT_CNT_W'(1)) begin
        head_r[q] <= next_r[head_r[q]];
      end
    end
    if (grant_any) begin
      sent_slot_r <= grant_slot;
    end
  end

  assign o_req_valid = sent_r;
  always_comb begin
    o_req = ram_out;
    o_req.slot = sent_slot_r;
  end

  // Find killed and finished requests
  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_state
    assign kill_hit[s] = busy_r[s] && live_r[s] && (i_ctx_abort[ctx_r[s]] || i_q_kill[qid_r[s]]);
    assign complete[s] = busy_r[s] && live_r[s] && !in_gen_r[s] && pending_r[s] == '0;
  end

  // Report one finished request a cycle
  abx_prio_enc #(
      .N(RD_SLOTS)
  ) u_report (
      .i_req   (done_pend_r),
      .o_valid (report_any),
      .o_idx   (report_idx),
      .o_onehot(report_onehot)
  );

  // Update slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      live_r <= '0;
      in_gen_r <= '0;
      done_pend_r <= '0;
      pending_r <= '0;
      done_valid_r <= 1'b0;
    end else begin
      for (int s = 0; s < RD_SLOTS; s++) begin
        logic [PEND_W-1:0] pending_nxt;
        logic              left_gen;

        pending_nxt = pending_r[s];
        if (i_issue_valid && i_issue_slot == SLOT_W'(s)) begin
          pending_nxt = pending_nxt + PEND_W'(i_issue_lines);
        end
        if (i_line_valid && i_line_slot == SLOT_W'(s)) begin
          pending_nxt = pending_nxt - 1'b1;
        end
        left_gen = 1'b0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          left_gen = left_gen || (i_last_valid[q] && i_last_slot[q] == SLOT_W'(s));
        end

        if (accept && free_onehot[s]) begin
          busy_r[s] <= 1'b1;
          live_r[s] <= 1'b1;
          in_gen_r[s] <= 1'b1;
          pending_r[s] <= '0;
        end else begin
          pending_r[s] <= pending_nxt;
          if (kill_hit[s] || complete[s]) begin
            live_r[s] <= 1'b0;
            done_pend_r[s] <= 1'b1;
          end
          if (report_onehot[s]) begin
            done_pend_r[s] <= 1'b0;
          end
          if (left_gen) begin
            in_gen_r[s] <= 1'b0;
          end
          if (busy_r[s] && !live_r[s] && !done_pend_r[s] && !in_gen_r[s]) begin
            busy_r[s] <= 1'b0;
          end
        end
      end
      done_valid_r <= report_any;
    end
  end

  // Keep request identity
  always_ff @(posedge i_clk) begin
    if (accept) begin
      tag_r[free_idx] <= i_ld.tag;
      ctx_r[free_idx] <= i_ld.ctx;
      qid_r[free_idx] <= i_ld.qid;
    end
    if (report_any) begin
      done_tag_r <= tag_r[report_idx];
    end
  end

  assign o_ld_done_valid = done_valid_r;
  assign o_ld_done_tag = done_tag_r;
  assign o_slot_live = busy_r & live_r;

  // Mark contexts with a live request or an unreported completion
  always_comb begin
    o_ctx_live = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (busy_r[s] && (live_r[s] || done_pend_r[s])) begin
        o_ctx_live[ctx_r[s]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [SLOT_CNT_W+QUEUE_IDX_W:0] listed;
  always_comb begin
    listed = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      listed = listed + (SLOT_CNT_W + QUEUE_IDX_W + 1)'(count_r[q]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> busy_r[i_issue_slot] && in_gen_r[i_issue_slot]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_valid |-> busy_r[i_line_slot] && live_r[i_line_slot]
                     && (pending_r[i_line_slot] != '0
                         || (i_issue_valid && i_issue_slot == i_line_slot)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_pend_r & ~busy_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (live_r & ~busy_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> busy_r[grant_slot]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sent_r != '0 |-> (sent_r & ~i_gen_idle) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    listed <= (SLOT_CNT_W + QUEUE_IDX_W + 1)'(RD_SLOTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ld_valid && !o_ld_ready |=> i_ld_valid && $stable(
      i_ld
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> i_ld.rows != '0 && i_ld.row_bytes != '0);
`endif

endmodule
