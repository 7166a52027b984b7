// Avail poller

module abx_ring_poll
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  ring_cfg_t    [NUM_QUEUES-1:0]       i_q_cfg,
    input  logic         [NUM_QUEUES-1:0]       i_q_doorbell,
    input  logic         [NUM_QUEUES-1:0]       i_q_accept_en,
    input  logic         [NUM_QUEUES-1:0]       i_q_stop,
    input  logic         [NUM_QUEUES-1:0]       i_q_clear,
    input  logic         [NUM_QUEUES-1:0]       i_q_done_valid,
    input  logic         [NUM_QUEUES-1:0][ 2:0] i_q_done_count,
    output logic         [NUM_QUEUES-1:0][15:0] o_q_last_avail,
    output logic         [NUM_QUEUES-1:0]       o_q_fault,
    output logic         [NUM_QUEUES-1:0]       o_q_idle,
    // Acceptance
    output logic         [NUM_QUEUES-1:0]       o_q_waiting,
    output logic         [NUM_QUEUES-1:0][ 4:0] o_q_word,
    input  logic                                i_alloc_valid,
    input  qid_t                                i_alloc_qid,
    // Poll reads
    output logic                                o_rd_valid,
    output ring_rd_req_t                        o_rd_req,
    input  logic                                i_rd_grant,
    input  logic                                i_rsp_valid,
    input  ring_rd_rsp_t                        i_rsp,
    output logic                                o_entry_we,
    output qid_t                                o_entry_qid,
    output logic         [         511:0]       o_entry_data,
    // Queue faults found by the walker, same pipeline depth as our own
    input  logic                                i_walk_qerr_valid,
    input  q_err_t                              i_walk_qerr,
    output logic                                o_qerr_valid,
    output q_err_t                              o_qerr,
    // NO_NOTIFY writes
    output logic                                o_nn_valid,
    input  logic                                i_nn_ready,
    output qid_t                                o_nn_qid,
    output logic                                o_nn_set,
    input  logic         [NUM_QUEUES-1:0]       i_nn_done
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned BLOCK_W = AXI_ADDR_W - 6;
  localparam logic [2:0] JOBS_MAX = 3'(MAX_JOBS_PER_QUEUE);

  typedef enum logic [2:0] {
    PS_IDLE = 3'd0,
    PS_WORK = 3'd1,
    PS_CHECK1 = 3'd2,
    PS_NN_CLR = 3'd3,
    PS_NN_WAIT = 3'd4,
    PS_CHECK2 = 3'd5,
    PS_FAULT = 3'd6
  } poll_state_e;

  // Per-queue state
  poll_state_e [NQ-1:0] state_r;
  poll_state_e [NQ-1:0] state_nxt;
  logic [NQ-1:0] latch_r;
  logic [NQ-1:0] latch_nxt;
  logic [NQ-1:0] idx_need_r;
  logic [NQ-1:0] idx_need_nxt;
  logic [NQ-1:0] set_need_r;
  logic [NQ-1:0] set_need_nxt;
  logic [NQ-1:0] rd_out_r;
  logic [NQ-1:0] rd_out_nxt;
  logic [NQ-1:0] rd_entry_r;
  logic [NQ-1:0] rd_entry_nxt;
  logic [NQ-1:0] stale_r;
  logic [NQ-1:0] stale_nxt;
  logic [NQ-1:0][15:0] avail_r;
  logic [NQ-1:0][15:0] avail_nxt;
  logic [NQ-1:0][15:0] consumed_r;
  logic [NQ-1:0][15:0] consumed_nxt;
  logic [NQ-1:0][15:0] fetched_r;
  logic [NQ-1:0][15:0] fetched_nxt;
  logic [NQ-1:0][4:0] word_r;
  logic [NQ-1:0][4:0] word_nxt;
  logic [NQ-1:0][4:0] fetch_word_r;
  logic [NQ-1:0][5:0] fetch_count_r;
  logic [NQ-1:0][BLOCK_W-1:0] rd_block_r;
  logic [NQ-1:0][2:0] jobs_r;
  logic [NQ-1:0][2:0] jobs_nxt;
  logic [NQ-1:0][2:0] nn_out_r;
  logic [NQ-1:0][2:0] nn_out_nxt;

  logic [NQ-1:0] run;
  logic [NQ-1:0] want_idx;
  logic [NQ-1:0] want_entry;
  logic [NQ-1:0][16:0] qsize;

  // Read build stages
  logic build_valid_r;
  qid_t build_qid_r;
  logic build_entry_r;
  logic req_valid_r;
  qid_t req_qid_r;
  logic [BLOCK_W-1:0] req_block_r;
  logic build_load;
  logic req_load;
  logic build_cancel;
  logic req_cancel;
  logic [NQ-1:0] poll_grant;
  qid_t poll_grant_idx;
  logic poll_grant_valid;

  // Response stage
  logic rsp_valid_r;
  qid_t rsp_qid_r;
  logic rsp_entry_r;
  logic rsp_err_r;
  logic [15:0] rsp_idx_r;
  qid_t rsp_qid;

  // NO_NOTIFY request register
  logic nn_valid_r;
  qid_t nn_qid_r;
  logic nn_set_r;
  logic [NQ-1:0] nn_req;
  logic [NQ-1:0] nn_grant;
  qid_t nn_grant_idx;
  logic nn_grant_valid;
  logic nn_load;

  // Fault events
  logic qerr_valid_r;
  q_err_t qerr_r;
  logic own_err_valid;
  q_err_t own_err;
  logic qerr_fire;
  q_err_t qerr_next;

  // Queue sizes and the run condition
  for (genvar q = 0; q < NQ; q++) begin : g_size
    assign qsize[q] = i_q_cfg[q].size;
    assign run[q]   = i_q_accept_en[q] && !i_q_stop[q] && state_r[q] != PS_FAULT;
  end

  // Select a queue that needs a poll read
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      want_idx[q] = run[q] && idx_need_r[q] && !rd_out_r[q] &&
          (state_r[q] == PS_WORK || state_r[q] == PS_CHECK1 || state_r[q] == PS_CHECK2);
      want_entry[q] = run[q] && !idx_need_r[q] && !rd_out_r[q] && state_r[q] == PS_WORK &&
          consumed_r[q] == fetched_r[q] && avail_r[q] != consumed_r[q];
    end
  end

  assign build_load = !build_valid_r || build_cancel || req_load;

  abx_rr_arb #(
      .N(NQ)
  ) u_poll_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (want_idx | want_entry),
      .i_accept   (build_load),
      .o_grant    (poll_grant),
      .o_grant_idx(poll_grant_idx),
      .o_valid    (poll_grant_valid)
  );

  // Build the block address of the granted read
  logic [63:1] build_avail;
  logic [63:17] build_high_next;
  logic [16:0] build_size;
  logic [15:0] build_slot;
  logic [16:0] entry_low;
  logic [BLOCK_W-1:0] entry_block;
  logic [4:0] entry_word;
  logic [15:0] to_end;
  logic [15:0] to_avail;
  logic [5:0] block_room;
  logic [5:0] count_end;
  logic [5:0] count_avail;
  logic [5:0] fetch_count;
  logic [BLOCK_W-1:0] build_block;

  assign build_avail = i_q_cfg[build_qid_r].avail_addr[63:1];
  assign build_high_next = i_q_cfg[build_qid_r].avail_high_next;
  assign build_size = i_q_cfg[build_qid_r].size;
  assign build_slot = consumed_r[build_qid_r] & i_q_cfg[build_qid_r].size_mask;

  // Ring entry i sits at AVAIL + 4 + 2 (i mod S), counted in halfwords here
  assign entry_low = {1'b0, build_avail[16:1]} + 17'd2 + {1'b0, build_slot};
  assign entry_block = {entry_low[16] ? build_high_next : build_avail[63:17], entry_low[15:5]};
  assign entry_word = entry_low[4:0];

  assign to_end = 16'(build_size - {1'b0, build_slot});
  assign to_avail = avail_r[build_qid_r] - consumed_r[build_qid_r];
  assign block_room = 6'd32 - {1'b0, entry_word};
  assign count_end = (to_end > 16'd32) ? 6'd32 : to_end[5:0];
  assign count_avail = (to_avail > 16'd32) ? 6'd32 : to_avail[5:0];

  always_comb begin
    fetch_count = block_room;
    if (count_end < fetch_count) begin
      fetch_count = count_end;
    end
    if (count_avail < fetch_count) begin
      fetch_count = count_avail;
    end
  end

  assign build_block = build_entry_r ? entry_block : i_q_cfg[build_qid_r].avail_idx_addr[63:6];

  // Drop a read that has not reached the port when its queue stops running
  assign build_cancel = build_valid_r && !run[build_qid_r];
  assign req_cancel = req_valid_r && !run[req_qid_r];
  assign req_load = build_valid_r && !build_cancel && (!req_valid_r || req_cancel || i_rd_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_valid_r <= 1'b0;
      build_qid_r <= '0;
      build_entry_r <= 1'b0;
      req_valid_r <= 1'b0;
      req_qid_r <= '0;
      req_block_r <= '0;
    end else begin
      if (build_load) begin
        build_valid_r <= poll_grant_valid;
        build_qid_r   <= poll_grant_idx;
        build_entry_r <= want_entry[poll_grant_idx];
      end
      if (req_load) begin
        req_valid_r <= 1'b1;
        req_qid_r   <= build_qid_r;
        req_block_r <= build_block;
      end else if (req_cancel || i_rd_grant) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  // Remember where each fetched block starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_word_r <= '0;
      fetch_count_r <= '0;
      rd_block_r <= '0;
    end else if (req_load) begin
      fetch_word_r[build_qid_r] <= entry_word;
      fetch_count_r[build_qid_r] <= fetch_count;
      rd_block_r[build_qid_r] <= build_block;
    end
  end

  assign o_rd_valid = req_valid_r && run[req_qid_r];
  always_comb begin
    o_rd_req = '0;
    o_rd_req.tag = RING_TAG_W'({1'b1, CTX_W'(req_qid_r)});
    o_rd_req.qid = req_qid_r;
    o_rd_req.addr = {req_block_r, 6'd0};
  end

  // Pick avail.idx out of the block and write ring entries to the buffer
  logic [ 5:0] idx_offset;
  logic [15:0] idx_value;

  assign rsp_qid = i_rsp.tag[QUEUE_W-1:0];
  assign idx_offset = {i_q_cfg[rsp_qid].avail_idx_addr[5:1], 1'b0};
  assign idx_value = i_rsp.data[{idx_offset, 3'd0}+:16];

  assign o_entry_we = i_rsp_valid && rd_entry_r[rsp_qid] && !i_rsp.err;
  assign o_entry_qid = rsp_qid;
  assign o_entry_data = i_rsp.data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_qid_r   <= '0;
      rsp_entry_r <= 1'b0;
      rsp_err_r   <= 1'b0;
      rsp_idx_r   <= '0;
    end else begin
      rsp_valid_r <= i_rsp_valid && !i_q_stop[rsp_qid];
      rsp_qid_r   <= rsp_qid;
      rsp_entry_r <= rd_entry_r[rsp_qid];
      rsp_err_r   <= i_rsp.err;
      rsp_idx_r   <= idx_value;
    end
  end

  // Check avail.idx against the consumed index and the previous read
  logic [15:0] ahead_consumed;
  logic [15:0] ahead_previous;
  logic idx_corrupt;
  logic idx_moved;
  logic rsp_live;

  assign ahead_consumed = rsp_idx_r - consumed_r[rsp_qid_r];
  assign ahead_previous = rsp_idx_r - avail_r[rsp_qid_r];
  assign idx_corrupt = {1'b0, ahead_consumed} > qsize[rsp_qid_r] ||
      {1'b0, ahead_previous} > qsize[rsp_qid_r];
  assign idx_moved = rsp_idx_r != avail_r[rsp_qid_r];
  assign rsp_live = rsp_valid_r && !i_q_stop[rsp_qid_r] && state_r[rsp_qid_r] != PS_FAULT;

  always_comb begin
    own_err_valid = 1'b0;
    own_err = '0;
    own_err.qid = rsp_qid_r;
    if (rsp_live && rsp_err_r) begin
      own_err_valid = 1'b1;
      own_err.code  = LOG_RING_READ_ERROR;
      own_err.addr  = {rd_block_r[rsp_qid_r], 6'd0};
    end else if (rsp_live && !rsp_entry_r && !stale_r[rsp_qid_r] && idx_corrupt) begin
      own_err_valid = 1'b1;
      own_err.code  = LOG_RING_CORRUPT;
      own_err.head  = rsp_idx_r;
      own_err.addr  = i_q_cfg[rsp_qid_r].avail_idx_addr;
    end
  end

  // Per-queue state machine
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      state_nxt[q] = state_r[q];
      latch_nxt[q] = latch_r[q];
      idx_need_nxt[q] = idx_need_r[q];
      set_need_nxt[q] = set_need_r[q];
      rd_out_nxt[q] = rd_out_r[q];
      rd_entry_nxt[q] = rd_entry_r[q];
      stale_nxt[q] = stale_r[q];
      avail_nxt[q] = avail_r[q];
      consumed_nxt[q] = consumed_r[q];
      fetched_nxt[q] = fetched_r[q];
      word_nxt[q] = word_r[q];
      jobs_nxt[q] = jobs_r[q];
      nn_out_nxt[q] = nn_out_r[q];

      // Start a poll on a doorbell
      if (state_r[q] == PS_IDLE && latch_r[q] && run[q]) begin
        state_nxt[q] = PS_WORK;
        idx_need_nxt[q] = 1'b1;
        set_need_nxt[q] = 1'b1;
      end

      // Every entry up to the last avail.idx read is taken
      if (state_r[q] == PS_WORK && run[q] && !idx_need_r[q] && !rd_out_r[q] &&
          consumed_r[q] == avail_r[q]) begin
        state_nxt[q] = PS_CHECK1;
        idx_need_nxt[q] = 1'b1;
      end

      // Wait for the NO_NOTIFY clear to land, then read avail.idx again
      if (state_r[q] == PS_NN_WAIT && run[q] && nn_out_r[q] == '0) begin
        state_nxt[q] = PS_CHECK2;
        idx_need_nxt[q] = 1'b1;
      end

      // Issue a poll read, which consumes the doorbell latch for avail.idx
      if (build_load && poll_grant_valid && poll_grant[q]) begin
        rd_out_nxt[q]   = 1'b1;
        rd_entry_nxt[q] = want_entry[q];
        if (!want_entry[q]) begin
          idx_need_nxt[q] = 1'b0;
          latch_nxt[q] = 1'b0;
        end
      end
      if ((build_cancel && build_qid_r == qid_t'(q)) ||
          (req_cancel && req_qid_r == qid_t'(q))) begin
        rd_out_nxt[q] = 1'b0;
      end

      // Take a poll response
      if (rsp_valid_r && rsp_qid_r == qid_t'(q)) begin
        rd_out_nxt[q] = 1'b0;
        stale_nxt[q]  = 1'b0;
        if (rsp_live && !rsp_err_r && !stale_r[q]) begin
          if (rsp_entry_r) begin
            fetched_nxt[q] = consumed_r[q] + 16'(fetch_count_r[q]);
            word_nxt[q] = fetch_word_r[q];
          end else if (!idx_corrupt) begin
            avail_nxt[q] = rsp_idx_r;
            if (state_r[q] == PS_CHECK1) begin
              state_nxt[q] = idx_moved ? PS_WORK : PS_NN_CLR;
            end else if (state_r[q] == PS_CHECK2) begin
              if (idx_moved || latch_r[q]) begin
                state_nxt[q] = PS_WORK;
                set_need_nxt[q] = 1'b1;
              end else begin
                state_nxt[q] = PS_IDLE;
              end
            end
          end
        end
      end

      // NO_NOTIFY requests
      if (nn_load && nn_grant_valid && nn_grant[q]) begin
        if (set_need_r[q]) begin
          set_need_nxt[q] = 1'b0;
        end else begin
          state_nxt[q] = PS_NN_WAIT;
        end
      end
      nn_out_nxt[q] = nn_out_r[q] + 3'(nn_load && nn_grant_valid && nn_grant[q]) -
          3'(i_nn_done[q] && nn_out_r[q] != '0);

      // Accept an entry
      if (i_alloc_valid && i_alloc_qid == qid_t'(q)) begin
        consumed_nxt[q] = consumed_r[q] + 16'd1;
        word_nxt[q] = word_r[q] + 5'd1;
      end
      jobs_nxt[q] = jobs_r[q] + 3'(i_alloc_valid && i_alloc_qid == qid_t'(q)) -
          (i_q_done_valid[q] ? i_q_done_count[q] : 3'd0);

      // Pause when the queue may not run, and poll again when it may
      if (!run[q] && state_r[q] != PS_FAULT) begin
        if (state_r[q] != PS_IDLE && !i_q_stop[q]) begin
          latch_nxt[q] = 1'b1;
        end
        state_nxt[q] = PS_IDLE;
        idx_need_nxt[q] = 1'b0;
        set_need_nxt[q] = 1'b0;
        fetched_nxt[q] = consumed_r[q];
        if (rd_out_nxt[q]) begin
          stale_nxt[q] = 1'b1;
        end
      end

      // Enter needs-reset
      if (qerr_fire && qerr_next.qid == qid_t'(q)) begin
        state_nxt[q] = PS_FAULT;
        idx_need_nxt[q] = 1'b0;
        set_need_nxt[q] = 1'b0;
        fetched_nxt[q] = consumed_r[q];
      end

      // A stopped queue's reads are dead and answer nothing
      if (i_q_stop[q]) begin
        rd_out_nxt[q] = 1'b0;
        stale_nxt[q]  = 1'b0;
      end

      // Doorbells are kept whatever the state
      if (i_q_doorbell[q]) begin
        latch_nxt[q] = 1'b1;
      end

      // End of a queue reset
      if (i_q_clear[q]) begin
        state_nxt[q] = PS_IDLE;
        latch_nxt[q] = 1'b0;
        idx_need_nxt[q] = 1'b0;
        set_need_nxt[q] = 1'b0;
        rd_out_nxt[q] = 1'b0;
        stale_nxt[q] = 1'b0;
        avail_nxt[q] = '0;
        consumed_nxt[q] = '0;
        fetched_nxt[q] = '0;
        word_nxt[q] = '0;
        jobs_nxt[q] = '0;
        nn_out_nxt[q] = '0;
      end
    end
  end

  // Merge own faults with the walker's, once per queue until it is cleared
  always_comb begin
    qerr_next = own_err;
    if (!own_err_valid) begin
      qerr_next = i_walk_qerr;
    end
  end
  assign qerr_fire = (own_err_valid || i_walk_qerr_valid) && !i_q_stop[qerr_next.qid] &&
      state_r[qerr_next.qid] != PS_FAULT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NQ{PS_IDLE}};
      latch_r <= '0;
      idx_need_r <= '0;
      set_need_r <= '0;
      rd_out_r <= '0;
      rd_entry_r <= '0;
      stale_r <= '0;
      avail_r <= '0;
      consumed_r <= '0;
      fetched_r <= '0;
      word_r <= '0;
      jobs_r <= '0;
      nn_out_r <= '0;
      qerr_valid_r <= 1'b0;
      qerr_r <= '0;
    end else begin
      state_r <= state_nxt;
      latch_r <= latch_nxt;
      idx_need_r <= idx_need_nxt;
      set_need_r <= set_need_nxt;
      rd_out_r <= rd_out_nxt;
      rd_entry_r <= rd_entry_nxt;
      stale_r <= stale_nxt;
      avail_r <= avail_nxt;
      consumed_r <= consumed_nxt;
      fetched_r <= fetched_nxt;
      word_r <= word_nxt;
      jobs_r <= jobs_nxt;
      nn_out_r <= nn_out_nxt;
      qerr_valid_r <= qerr_fire;
      qerr_r <= qerr_next;
    end
  end

  assign o_qerr_valid = qerr_valid_r;
  assign o_qerr = qerr_r;

  // NO_NOTIFY writes, a set before a clear of the same queue
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      nn_req[q] = run[q] && (set_need_r[q] || state_r[q] == PS_NN_CLR);
    end
  end

  assign nn_load = !nn_valid_r || i_nn_ready;

  abx_rr_arb #(
      .N(NQ)
  ) u_nn_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (nn_req),
      .i_accept   (nn_load),
      .o_grant    (nn_grant),
      .o_grant_idx(nn_grant_idx),
      .o_valid    (nn_grant_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nn_valid_r <= 1'b0;
      nn_qid_r   <= '0;
      nn_set_r   <= 1'b0;
    end else if (nn_load) begin
      nn_valid_r <= nn_grant_valid;
      nn_qid_r   <= nn_grant_idx;
      nn_set_r   <= set_need_r[nn_grant_idx];
    end
  end

  assign o_nn_valid = nn_valid_r && i_rst_n;
  assign o_nn_qid   = nn_qid_r;
  assign o_nn_set   = nn_set_r;

  // Outputs to acceptance, the walker and the queue idle flag
  for (genvar q = 0; q < NQ; q++) begin : g_out
    assign o_q_last_avail[q] = consumed_r[q];
    assign o_q_fault[q] = state_r[q] == PS_FAULT;
    assign o_q_word[q] = word_r[q];
    assign o_q_waiting[q] = run[q] && state_r[q] == PS_WORK && consumed_r[q] != fetched_r[q] &&
        jobs_r[q] < JOBS_MAX;
    assign o_q_idle[q] = (state_r[q] == PS_IDLE || state_r[q] == PS_FAULT) && !rd_out_r[q] &&
        !(nn_valid_r && nn_qid_r == qid_t'(q)) && (nn_out_r[q] == '0 || i_q_stop[q]) &&
        !(rsp_valid_r && rsp_qid_r == qid_t'(q));
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar q = 0; q < NQ; q++) begin : g_assert
    // The consumed index never passes the last avail.idx read
    assert property (state_r[q] == PS_WORK && !idx_need_r[q] |->
                     {1'b0, 16'(avail_r[q] - consumed_r[q])} <= qsize[q]);
    assert property (i_alloc_valid && i_alloc_qid == qid_t'(q) |-> consumed_r[q] != fetched_r[q]);
    assert property (i_alloc_valid && i_alloc_qid == qid_t'(q) |-> jobs_r[q] < JOBS_MAX);
    // Buffered entries lie between the consumed index and avail.idx
    assert property (16'(fetched_r[q] - consumed_r[q]) <= 16'(avail_r[q] - consumed_r[q]));
    assert property (16'(fetched_r[q] - consumed_r[q]) <= 16'd32);
    // Returns never exceed acceptances
    assert property (i_q_done_valid[q] && !i_q_clear[q] |-> i_q_done_count[q] <= jobs_r[q] +
                     3'(i_alloc_valid && i_alloc_qid == qid_t'(q)));
    assert property (jobs_r[q] <= JOBS_MAX);
    assert property (nn_out_r[q] != 3'd7);
  end

  // One poll read per queue tag, and one response per read
  assert property (i_rd_grant |-> o_rd_valid);
  assert property (i_rsp_valid |-> rd_out_r[rsp_qid] || i_q_stop[rsp_qid]);
  if (QUEUE_W < CTX_W) begin : g_tag_check
    assert property (i_rsp_valid |-> i_rsp.tag[CTX_W-1:QUEUE_W] == '0);
  end
  assert property (build_valid_r |-> rd_out_r[build_qid_r] || !run[build_qid_r]);
  assert property (poll_grant_valid && build_load |-> !rd_out_r[poll_grant_idx]);

  // NO_NOTIFY requests hold until taken
  assert property (o_nn_valid && !i_nn_ready |=> o_nn_valid && $stable({o_nn_qid, o_nn_set}));
  assert property (!(own_err_valid && i_walk_qerr_valid));
`endif

endmodule : abx_ring_poll
