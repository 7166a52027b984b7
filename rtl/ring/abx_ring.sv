// Avail poller and chain walker

module abx_ring
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  q_cfg_t       [NUM_QUEUES-1:0]       i_q_cfg,
    input  logic         [NUM_QUEUES-1:0]       i_q_doorbell,
    input  logic         [NUM_QUEUES-1:0]       i_q_accept_en,
    input  logic         [NUM_QUEUES-1:0]       i_q_stop,
    input  logic         [NUM_QUEUES-1:0]       i_q_clear,
    output logic         [NUM_QUEUES-1:0][15:0] o_q_last_avail,
    output logic         [NUM_QUEUES-1:0]       o_q_idle,
    output logic                                o_rd_valid,
    input  logic                                i_rd_ready,
    output ring_rd_req_t                        o_rd_req,
    input  logic                                i_rsp_valid,
    input  ring_rd_rsp_t                        i_rsp,
    output logic                                o_accept_valid,
    input  logic                                i_accept_ready,
    output accept_t                             o_accept,
    input  logic         [NUM_QUEUES-1:0]       i_q_done_valid,
    input  logic         [NUM_QUEUES-1:0][ 2:0] i_q_done_count,
    output logic                                o_nn_valid,
    input  logic                                i_nn_ready,
    output qid_t                                o_nn_qid,
    output logic                                o_nn_set,
    input  logic         [NUM_QUEUES-1:0]       i_nn_done,
    output job_t         [   NUM_CTX-1:0]       o_job,
    output logic         [   NUM_CTX-1:0]       o_ctx_busy,
    output logic         [NUM_QUEUES-1:0]       o_disp_valid,
    output ctx_t         [NUM_QUEUES-1:0]       o_disp_ctx,
    input  logic         [NUM_QUEUES-1:0]       i_disp_take,
    output logic                                o_walk_fail_valid,
    output job_err_t                            o_walk_fail,
    output logic                                o_qerr_valid,
    output q_err_t                              o_qerr,
    input  logic         [   NUM_CTX-1:0]       i_ctx_abort,
    input  logic         [   NUM_CTX-1:0]       i_ctx_release,
    output logic         [   NUM_CTX-1:0]       o_ctx_idle
);

  localparam int unsigned BLOCK_W = AXI_ADDR_W - 6;
  localparam int unsigned REQS = NUM_CTX + 1;

  // Ring configuration, registered twice. Ring registers change only while
  // their queue is disabled, and the first read of a newly enabled queue is
  // built three cycles after the enable leaves the register file.
  logic [NUM_QUEUES-1:0][63:0] desc_addr_r;
  logic [NUM_QUEUES-1:0][63:0] avail_addr_r;
  logic [NUM_QUEUES-1:0][3:0] size_log2_r;
  logic [NUM_QUEUES-1:0][16:0] size;
  ring_cfg_t [NUM_QUEUES-1:0] ring_cfg_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_cfg
    assign size[q] = 17'd1 << size_log2_r[q];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        desc_addr_r[q]  <= '0;
        avail_addr_r[q] <= '0;
        size_log2_r[q]  <= '0;
        ring_cfg_r[q]   <= '0;
      end else begin
        desc_addr_r[q] <= i_q_cfg[q].desc_addr;
        avail_addr_r[q] <= i_q_cfg[q].avail_addr;
        size_log2_r[q] <= i_q_cfg[q].size_log2;
        ring_cfg_r[q].desc_addr <= desc_addr_r[q];
        ring_cfg_r[q].desc_high_next <= desc_addr_r[q][63:20] + 44'd1;
        ring_cfg_r[q].avail_addr <= avail_addr_r[q];
        ring_cfg_r[q].avail_high_next <= avail_addr_r[q][63:17] + 47'd1;
        ring_cfg_r[q].avail_idx_addr <= avail_addr_r[q] + 64'd2;
        ring_cfg_r[q].size <= size[q];
        ring_cfg_r[q].size_mask <= 16'(size[q] - 17'd1);
        ring_cfg_r[q].chain_limit <= (size[q] > 17'(MAX_CHAIN)) ? 4'(MAX_CHAIN) : size[q][3:0];
      end
    end
  end

  // Response register
  logic rsp_valid_r;
  ring_rd_rsp_t rsp_r;
  logic rsp_poll;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_r <= '0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
      rsp_r <= i_rsp;
    end
  end

  assign rsp_poll = rsp_r.tag[RING_TAG_W-1];

  // Poller
  logic [NUM_QUEUES-1:0] q_fault;
  logic [NUM_QUEUES-1:0] q_poll_idle;
  logic [NUM_QUEUES-1:0] q_waiting;
  logic [NUM_QUEUES-1:0][4:0] q_word;
  logic poll_rd_valid;
  ring_rd_req_t poll_rd_req;
  logic poll_rd_grant;
  logic entry_we;
  qid_t entry_qid;
  logic [511:0] entry_data;
  logic walk_qerr_valid;
  q_err_t walk_qerr;

  // Acceptance
  logic alloc_valid;
  ctx_t alloc_ctx;
  qid_t alloc_qid;
  logic [15:0] alloc_head;
  logic [63:0] alloc_head_addr;
  logic alloc_head_bad;
  logic accept_busy;
  qid_t accept_qid;

  // Walker
  logic [NUM_CTX-1:0] walk_rd_req;
  logic [NUM_CTX-1:0][BLOCK_W-1:0] walk_rd_block;
  logic [NUM_CTX-1:0] walk_rd_grant;
  logic [NUM_CTX-1:0] rows_req;
  logic [NUM_CTX-1:0][MAX_DBUFS-1:0][31:0] dbuf_len;
  logic rows_wr_valid;
  ctx_t rows_wr_ctx;
  logic [$clog2(MAX_DBUFS)-1:0] rows_wr_index;
  logic [15:0] rows_wr_first;
  logic rows_done_valid;
  ctx_t rows_done_ctx;
  logic rows_done_ok;
  logic rows_busy;
  ctx_t rows_busy_ctx;
  job_t [NUM_CTX-1:0] job;
  logic [NUM_CTX-1:0] ctx_busy;
  logic [NUM_CTX-1:0] ctx_ready;
  logic [NUM_CTX-1:0] ctx_failed;
  logic [NUM_CTX-1:0] ctx_active;
  logic [NUM_CTX-1:0] walk_ctx_idle;
  qid_t [NUM_CTX-1:0] ctx_qid;

  abx_ring_poll u_poll (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_q_cfg          (ring_cfg_r),
      .i_q_doorbell     (i_q_doorbell),
      .i_q_accept_en    (i_q_accept_en),
      .i_q_stop         (i_q_stop),
      .i_q_clear        (i_q_clear),
      .i_q_done_valid   (i_q_done_valid),
      .i_q_done_count   (i_q_done_count),
      .o_q_last_avail   (o_q_last_avail),
      .o_q_fault        (q_fault),
      .o_q_idle         (q_poll_idle),
      .o_q_waiting      (q_waiting),
      .o_q_word         (q_word),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_qid      (alloc_qid),
      .o_rd_valid       (poll_rd_valid),
      .o_rd_req         (poll_rd_req),
      .i_rd_grant       (poll_rd_grant),
      .i_rsp_valid      (rsp_valid_r && rsp_poll),
      .i_rsp            (rsp_r),
      .o_entry_we       (entry_we),
      .o_entry_qid      (entry_qid),
      .o_entry_data     (entry_data),
      .i_walk_qerr_valid(walk_qerr_valid),
      .i_walk_qerr      (walk_qerr),
      .o_qerr_valid     (o_qerr_valid),
      .o_qerr           (o_qerr),
      .o_nn_valid       (o_nn_valid),
      .i_nn_ready       (i_nn_ready),
      .o_nn_qid         (o_nn_qid),
      .o_nn_set         (o_nn_set),
      .i_nn_done        (i_nn_done)
  );

  abx_ring_accept u_accept (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_q_cfg          (ring_cfg_r),
      .i_q_waiting      (q_waiting),
      .i_q_word         (q_word),
      .i_ctx_busy       (ctx_busy),
      .i_entry_we       (entry_we),
      .i_entry_qid      (entry_qid),
      .i_entry_data     (entry_data),
      .o_accept_valid   (o_accept_valid),
      .i_accept_ready   (i_accept_ready),
      .o_accept         (o_accept),
      .o_alloc_valid    (alloc_valid),
      .o_alloc_ctx      (alloc_ctx),
      .o_alloc_qid      (alloc_qid),
      .o_alloc_head     (alloc_head),
      .o_alloc_head_addr(alloc_head_addr),
      .o_alloc_head_bad (alloc_head_bad),
      .o_busy           (accept_busy),
      .o_busy_qid       (accept_qid)
  );

  abx_ring_walk u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_q_cfg          (ring_cfg_r),
      .i_q_stop         (i_q_stop),
      .i_q_fault        (q_fault),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_ctx      (alloc_ctx),
      .i_alloc_qid      (alloc_qid),
      .i_alloc_head     (alloc_head),
      .i_alloc_head_addr(alloc_head_addr),
      .i_alloc_head_bad (alloc_head_bad),
      .o_rd_req         (walk_rd_req),
      .o_rd_block       (walk_rd_block),
      .i_rd_grant       (walk_rd_grant),
      .i_rsp_valid      (rsp_valid_r && !rsp_poll),
      .i_rsp            (rsp_r),
      .o_rows_req       (rows_req),
      .o_dbuf_len       (dbuf_len),
      .i_rows_wr_valid  (rows_wr_valid),
      .i_rows_wr_ctx    (rows_wr_ctx),
      .i_rows_wr_index  (rows_wr_index),
      .i_rows_wr_first  (rows_wr_first),
      .i_rows_done_valid(rows_done_valid),
      .i_rows_done_ctx  (rows_done_ctx),
      .i_rows_done_ok   (rows_done_ok),
      .i_rows_busy      (rows_busy),
      .i_rows_busy_ctx  (rows_busy_ctx),
      .o_job            (job),
      .o_ctx_busy       (ctx_busy),
      .o_ctx_ready      (ctx_ready),
      .o_ctx_failed     (ctx_failed),
      .o_ctx_active     (ctx_active),
      .o_ctx_idle       (walk_ctx_idle),
      .i_ctx_abort      (i_ctx_abort),
      .i_ctx_release    (i_ctx_release),
      .o_walk_fail_valid(o_walk_fail_valid),
      .o_walk_fail      (o_walk_fail),
      .o_qerr_valid     (walk_qerr_valid),
      .o_qerr           (walk_qerr)
  );

  abx_ring_rows u_rows (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (rows_req),
      .i_job       (job),
      .i_dbuf_len  (dbuf_len),
      .i_ctx_abort (i_ctx_abort),
      .o_wr_valid  (rows_wr_valid),
      .o_wr_ctx    (rows_wr_ctx),
      .o_wr_index  (rows_wr_index),
      .o_wr_first  (rows_wr_first),
      .o_done_valid(rows_done_valid),
      .o_done_ctx  (rows_done_ctx),
      .o_done_ok   (rows_done_ok),
      .o_busy      (rows_busy),
      .o_busy_ctx  (rows_busy_ctx)
  );

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_qid
    assign ctx_qid[c] = job[c].qid;
  end

  abx_ring_disp u_disp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(alloc_valid),
      .i_alloc_ctx  (alloc_ctx),
      .i_ctx_busy   (ctx_busy),
      .i_ctx_qid    (ctx_qid),
      .i_ctx_ready  (ctx_ready),
      .i_ctx_failed (ctx_failed),
      .i_ctx_abort  (i_ctx_abort),
      .o_disp_valid (o_disp_valid),
      .o_disp_ctx   (o_disp_ctx),
      .i_disp_take  (i_disp_take)
  );

  assign o_job = job;
  assign o_ctx_busy = ctx_busy;

  // Ring read port: the chain contexts and the poller, round robin
  logic [REQS-1:0] rd_grant;
  logic [$clog2(REQS)-1:0] rd_grant_idx;
  logic rd_grant_valid;
  logic rd_load;
  logic out_valid_r;
  ring_rd_req_t out_req_r;
  ring_rd_req_t grant_req;

  assign rd_load = !out_valid_r || i_rd_ready;

  abx_rr_arb #(
      .N(REQS)
  ) u_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      ({poll_rd_valid, walk_rd_req}),
      .i_accept   (rd_load),
      .o_grant    (rd_grant),
      .o_grant_idx(rd_grant_idx),
      .o_valid    (rd_grant_valid)
  );

  always_comb begin
    grant_req = poll_rd_req;
    if (!rd_grant[NUM_CTX]) begin
      grant_req.tag  = RING_TAG_W'(rd_grant_idx);
      grant_req.qid  = job[ctx_t'(rd_grant_idx)].qid;
      grant_req.addr = {walk_rd_block[ctx_t'(rd_grant_idx)], 6'd0};
    end
  end

  assign walk_rd_grant = rd_load ? rd_grant[NUM_CTX-1:0] : '0;
  assign poll_rd_grant = rd_load && rd_grant[NUM_CTX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_req_r   <= '0;
    end else if (rd_load) begin
      out_valid_r <= rd_grant_valid;
      out_req_r   <= grant_req;
    end
  end

  assign o_rd_valid = out_valid_r && i_rst_n;
  assign o_rd_req   = out_req_r;

  // Idle flags count a read that is still waiting at the port
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_idle
    assign o_ctx_idle[c] = walk_ctx_idle[c] &&
        !(out_valid_r && out_req_r.tag == RING_TAG_W'(c)) &&
        !(rsp_valid_r && rsp_r.tag == RING_TAG_W'(c));
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_q_idle
    logic walking;

    always_comb begin
      walking = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_active[c] && job[c].qid == qid_t'(q)) begin
          walking = 1'b1;
        end
      end
    end

    assign o_q_idle[q] = q_poll_idle[q] && !walking && !(accept_busy && accept_qid == qid_t'(q)) &&
        !(out_valid_r && out_req_r.qid == qid_t'(q));
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Live reads by tag: a killed read is forgotten when its context aborts or its queue stops
  logic [2**RING_TAG_W-1:0] live_r;
  logic [RING_TAG_W-1:0] issue_tag;

  assign issue_tag = o_rd_req.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int t = 0; t < 2 ** RING_TAG_W; t++) begin
        if (o_rd_valid && i_rd_ready && issue_tag == RING_TAG_W'(t)) begin
          live_r[t] <= 1'b1;
        end else if (i_rsp_valid && i_rsp.tag == RING_TAG_W'(t)) begin
          live_r[t] <= 1'b0;
        end else if (t < NUM_CTX && i_ctx_abort[t%NUM_CTX]) begin
          live_r[t] <= 1'b0;
        end else if (t >= NUM_CTX && t - NUM_CTX < NUM_QUEUES &&
                     i_q_stop[(t - NUM_CTX) % NUM_QUEUES]) begin
          live_r[t] <= 1'b0;
        end
      end
    end
  end

  // At most one outstanding read per tag
  assert property (o_rd_valid && i_rd_ready |-> !live_r[issue_tag]);
  assert property (o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(o_rd_req));
  assert property (o_rd_valid |-> o_rd_req.addr[5:0] == '0);
  assert property (o_rd_valid && o_rd_req.tag[RING_TAG_W-1] |->
                   o_rd_req.tag[CTX_W-1:0] == CTX_W'(o_rd_req.qid));
  // One acceptance at a time, into a free context
  assert property (o_accept_valid && i_accept_ready |-> !ctx_busy[o_accept.ctx]);
  assert property (o_walk_fail_valid |-> ctx_busy[o_walk_fail.ctx]);
`endif

endmodule
