// Chain walker progress harness

// Every bound of this harness is proved without a depth limit on the formal build
// (two queues, two contexts). With STALL_MAX = 1 and RSP_MAX = 3, a read waits at
// most 5 cycles for its grant (GRANT_MAX is 12), a walk grants at most 22 reads 19
// cycles apart, one row count takes at most 170 cycles and lets at most one other
// job go first, a failure is reported within 4 cycles and a hold lasts at most 3.
// The prove task proves these phase bounds. The age task assumes them and proves
// that they add up to a whole walk of at most 843 cycles (AGE_ALL, within WALK_MAX
// = 938): 22 reads of at most 14 cycles and one more wait (322), two row counts
// of other jobs and its own (515), then the failure report. The same assertions,
// with the invariants as their own assertions, run as concurrent SVA in Verilator
// on the small build.

module abx_fv_walk
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_fv_pkg::*;
#(
  // The read port stalls at most STALL_MAX cycles in a row
  parameter int unsigned STALL_MAX = 1,
  // A read is answered at most RSP_MAX cycles after its handshake
  parameter int unsigned RSP_MAX = 3
) (
  input logic         i_clk,
  input logic         i_rst_n,
  input walk_choice_t i_choice
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NC = NUM_CTX;
  localparam int unsigned REQS = NC + 1;
  localparam int unsigned BLOCK_W = AXI_ADDR_W - 6;
  localparam int unsigned INDEX_W = $clog2(MAX_DBUFS);

  // Phase bounds, in cycles
  localparam int unsigned GRANT_MAX = 2 * (STALL_MAX + 1) * REQS;
  localparam int unsigned READ_MAX = GRANT_MAX + RSP_MAX + 4;
  localparam int unsigned READS_MAX = 2 * MAX_CHAIN + 2;
  localparam int unsigned DBUF_CYCLES = 21;
  localparam int unsigned ROWS_JOB_MAX = MAX_DBUFS * DBUF_CYCLES + 2;
  localparam int unsigned ROWS_OTHERS = NC - 1;
  localparam int unsigned FAIL_MAX = NC + 2;
  localparam int unsigned HOLD_MAX = 3;
  localparam int unsigned WALK_MAX = READS_MAX * READ_MAX +
      (ROWS_OTHERS + 2) * (ROWS_JOB_MAX + 1) + FAIL_MAX + HOLD_MAX;
  localparam int unsigned AGE_W = $clog2(WALK_MAX + 2);

  walk_choice_t ch;
  assign ch = i_choice;

  // Queue configuration, taken in reset: 16-byte aligned tables
  q_cfg_t [NQ-1:0] q_cfg_r;
  logic [NQ-1:0][16:0] qsize;
  logic [NQ-1:0][3:0] size_log2;

  // Give a random run queues of at least eight entries, so that whole chains fit
  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      size_log2[q] = ch.size_log2[q];
`ifndef FORMAL
      if (size_log2[q] < 4'd3) begin
        size_log2[q] = size_log2[q] + 4'd3;
      end
`endif
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        q_cfg_r[q] <= '0;
        q_cfg_r[q].desc_addr <= {ch.desc_base[q], 4'h0};
        q_cfg_r[q].size_log2 <= size_log2[q];
        q_cfg_r[q].enable <= 1'b1;
      end
    end
  end

  // The walker's view of it, as abx_ring registers it
  ring_cfg_t [NQ-1:0] ring_cfg;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      qsize[q] = 17'd1 << q_cfg_r[q].size_log2;
      ring_cfg[q] = '0;
      ring_cfg[q].desc_addr = q_cfg_r[q].desc_addr;
      ring_cfg[q].desc_high_next = q_cfg_r[q].desc_addr[63:20] + 44'd1;
      ring_cfg[q].size = qsize[q];
      ring_cfg[q].size_mask = 16'(qsize[q] - 17'd1);
      ring_cfg[q].chain_limit = (qsize[q] > 17'(MAX_CHAIN)) ? 4'(MAX_CHAIN) : qsize[q][3:0];
    end
  end

  // Environment state
  logic [NQ-1:0]  stop_r;
  logic [NQ-1:0]  fault_r;
  logic [NC-1:0]  abort_r;

  // Walker and row counter, wired as in abx_ring
  logic                                  alloc_valid;
  ctx_t                                  alloc_ctx;
  qid_t                                  alloc_qid;
  logic [15:0]                           alloc_head;
  logic [63:0]                           alloc_head_addr;
  logic                                  alloc_head_bad;
  logic [NC-1:0]                         walk_rd_req;
  logic [NC-1:0][BLOCK_W-1:0]            walk_rd_block;
  logic [NC-1:0]                         walk_rd_grant;
  logic                                  walk_rsp_valid;
  ring_rd_rsp_t                          rsp_r;
  logic [NC-1:0]                         rows_req;
  logic [NC-1:0][MAX_DBUFS-1:0][31:0]    dbuf_len;
  logic                                  rows_wr_valid;
  ctx_t                                  rows_wr_ctx;
  logic [INDEX_W-1:0]                    rows_wr_index;
  logic [15:0]                           rows_wr_first;
  logic                                  rows_done_valid;
  ctx_t                                  rows_done_ctx;
  logic                                  rows_done_ok;
  logic                                  rows_busy;
  ctx_t                                  rows_busy_ctx;
  job_t [NC-1:0]                         job;
  logic [NC-1:0]                         ctx_busy;
  logic [NC-1:0]                         ctx_ready;
  logic [NC-1:0]                         ctx_failed;
  logic [NC-1:0]                         ctx_active;
  logic [NC-1:0]                         ctx_idle;
  logic [NC-1:0]                         ctx_release;
  logic                                  walk_fail_valid;
  job_err_t                              walk_fail;
  logic                                  qerr_valid;
  q_err_t                                qerr;

  abx_ring_walk u_walk (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_q_cfg          (ring_cfg),
    .i_q_stop         (stop_r),
    .i_q_fault        (fault_r),
    .i_alloc_valid    (alloc_valid),
    .i_alloc_ctx      (alloc_ctx),
    .i_alloc_qid      (alloc_qid),
    .i_alloc_head     (alloc_head),
    .i_alloc_head_addr(alloc_head_addr),
    .i_alloc_head_bad (alloc_head_bad),
    .o_rd_req         (walk_rd_req),
    .o_rd_block       (walk_rd_block),
    .i_rd_grant       (walk_rd_grant),
    .i_rsp_valid      (walk_rsp_valid),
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
    .o_ctx_idle       (ctx_idle),
    .i_ctx_abort      (abort_r),
    .i_ctx_release    (ctx_release),
    .o_walk_fail_valid(walk_fail_valid),
    .o_walk_fail      (walk_fail),
    .o_qerr_valid     (qerr_valid),
    .o_qerr           (qerr)
  );

  abx_ring_rows u_rows (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req       (rows_req),
    .i_job       (job),
    .i_dbuf_len  (dbuf_len),
    .i_ctx_abort (abort_r),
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

  // Accept an entry into a free context of a running queue
  logic [16:0] head_low;

  assign alloc_valid = (&ch.alloc_go) && !ctx_busy[ch.alloc_ctx] && !stop_r[ch.alloc_qid] &&
      !fault_r[ch.alloc_qid];
  assign alloc_ctx = ch.alloc_ctx;
  assign alloc_qid = ch.alloc_qid;

  // A random run takes a head within the queue for 15 of 16 walks
  always_comb begin
    alloc_head = ch.alloc_head;
`ifndef FORMAL
    if (ch.alloc_head[15:12] != '0) begin
      alloc_head = ch.alloc_head & 16'(qsize[ch.alloc_qid] - 17'd1);
    end
`endif
  end

  assign head_low = {1'b0, q_cfg_r[ch.alloc_qid].desc_addr[19:4]} + {1'b0, alloc_head};
  assign alloc_head_addr = {q_cfg_r[ch.alloc_qid].desc_addr[63:20] + 44'(head_low[16]),
                            head_low[15:0], q_cfg_r[ch.alloc_qid].desc_addr[3:0]};
  assign alloc_head_bad = {1'b0, alloc_head} >= qsize[ch.alloc_qid];

  // Ring read port: the contexts and the poller, round robin, as in abx_ring
  logic [REQS-1:0]         rd_grant;
  logic [$clog2(REQS)-1:0] rd_grant_idx;
  logic                    rd_grant_valid;
  logic                    rd_load;
  logic                    rd_ready;
  logic                    out_valid_r;
  logic                    out_poll_r;
  ctx_t                    out_ctx_r;
  logic [1:0]              stall_r;

  abx_rr_arb #(
    .N(REQS)
  ) u_rd_arb (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      ({ch.poll_req, walk_rd_req}),
    .i_accept   (rd_load),
    .o_grant    (rd_grant),
    .o_grant_idx(rd_grant_idx),
    .o_valid    (rd_grant_valid)
  );

  assign rd_ready = ch.rd_ready || stall_r == 2'(STALL_MAX);
  assign rd_load = !out_valid_r || rd_ready;
  assign walk_rd_grant = rd_load ? rd_grant[NC-1:0] : '0;

  // Responses: a due read first, else any outstanding one, else a poller response
  logic [NC-1:0]      ost_r;
  logic [NC-1:0][2:0] oage_r;
  logic [NC-1:0]      due;
  logic               issue;
  logic               rsp_valid;
  logic               rsp_is_poll;
  ctx_t               rsp_ctx;
  logic [NC-1:0]      dead;
  logic [NC-1:0]      drop;

  assign issue = out_valid_r && rd_ready;

  // Response data: any bytes, or a block shaped like a plausible chain so that random
  // runs reach the row counter
  logic [511:0] rsp_data;

  always_comb begin
    logic [1:0] kind;
    logic [3:0] pos;
    qid_t q;
    desc_t desc;
    cmd_t cmd;
    kind = u_walk.kind_r[rsp_ctx];
    pos = u_walk.pos_r[rsp_ctx];
    q = job[rsp_ctx].qid;
    rsp_data = ch.rsp_data;
    if (ch.rsp_shape != '0) begin
      if (kind == 2'd2) begin
        cmd = cmd_t'(ch.rsp_data);
        cmd.m = {12'd0, ch.rsp_data[3:0]} + 16'd1;
        cmd.n = {12'd0, ch.rsp_data[7:4]} + 16'd1;
        cmd.k = {12'd0, ch.rsp_data[11:8]} + 16'd1;
        cmd.fmt = '0;
        cmd.lda = 32'd64;
        cmd.ldb = 32'd64;
        cmd.ldd = {26'd0, ch.rsp_data[17:12]} + 32'd16;
        rsp_data = 512'(cmd);
      end else begin
        desc = desc_t'(ch.rsp_data[127:0]);
        desc.next = desc.next & 16'(qsize[q] - 17'd1);
        desc.flags = '0;
        if (kind == 2'd1 || (kind == 2'd0 && pos != 4'd0 && u_walk.indirect_r[rsp_ctx])) begin
          desc.flags = desc.flags | DESC_F_WRITE;
        end
        if (kind == 2'd0 && !u_walk.indirect_r[rsp_ctx]) begin
          desc.flags = '0;
          desc.len = 32'd64;
          desc.addr[5:0] = '0;
        end
        if (ch.rsp_shape == 3'd3 || ch.rsp_data[127] ||
            (kind == 2'd0 && !u_walk.indirect_r[rsp_ctx] && ch.rsp_shape != 3'd1)) begin
          desc.flags = desc.flags | DESC_F_NEXT;
        end
        if (kind != 2'd0) begin
          desc.len = {20'd0, ch.rsp_data[43:32]} + 32'd16;
        end
        for (int w = 0; w < 4; w++) begin
          rsp_data[128*w+:128] = desc;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      due[c] = ost_r[c] && oage_r[c] == 3'(RSP_MAX);
      dead[c] = abort_r[c] || stop_r[job[c].qid] || fault_r[job[c].qid];
    end
    rsp_valid = 1'b0;
    rsp_is_poll = 1'b0;
    rsp_ctx = ch.rsp_ctx;
    if (ch.rsp_go && ost_r[ch.rsp_ctx]) begin
      rsp_valid = 1'b1;
    end else if (ch.rsp_poll) begin
      rsp_valid = 1'b1;
      rsp_is_poll = 1'b1;
    end
    for (int c = 0; c < NC; c++) begin
      if (due[c]) begin
        rsp_valid = 1'b1;
        rsp_is_poll = 1'b0;
        rsp_ctx = ctx_t'(c);
      end
    end
    // A dead read may also vanish without a response
    drop = '0;
    for (int c = 0; c < NC; c++) begin
      drop[c] = ch.drop_go && ost_r[c] && dead[c] && !(rsp_valid && !rsp_is_poll &&
                                                       rsp_ctx == ctx_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_poll_r <= 1'b0;
      out_ctx_r <= '0;
      stall_r <= '0;
      ost_r <= '0;
      oage_r <= '0;
      rsp_r <= '0;
      walk_rsp_valid <= 1'b0;
    end else begin
      if (rd_load) begin
        out_valid_r <= rd_grant_valid;
        out_poll_r <= rd_grant[NC];
        out_ctx_r <= ctx_t'(rd_grant_idx);
      end
      stall_r <= (out_valid_r && !rd_ready) ? stall_r + 2'd1 : '0;
      for (int c = 0; c < NC; c++) begin
        if (ost_r[c]) begin
          oage_r[c] <= oage_r[c] + 3'd1;
        end
        if ((rsp_valid && !rsp_is_poll && rsp_ctx == ctx_t'(c)) || drop[c]) begin
          ost_r[c] <= 1'b0;
        end
      end
      if (issue && !out_poll_r) begin
        ost_r[out_ctx_r] <= 1'b1;
        oage_r[out_ctx_r] <= 3'd1;
      end

      // The response register of abx_ring
      walk_rsp_valid <= rsp_valid && !rsp_is_poll;
      rsp_r.tag <= {rsp_is_poll, rsp_ctx};
      rsp_r.err <= &ch.rsp_err;
      rsp_r.data <= rsp_data;
    end
  end

  // Queue stop and fault, aborts of the queue's contexts, and the reset that clears them
  logic [NQ-1:0] owned;

  always_comb begin
    owned = '0;
    for (int c = 0; c < NC; c++) begin
      if (ctx_busy[c]) begin
        owned[job[c].qid] = 1'b1;
      end
    end
    for (int c = 0; c < NC; c++) begin
      ctx_release[c] = ch.release_go[c] && ctx_busy[c] &&
          (abort_r[c] || ctx_ready[c] || ctx_failed[c]) && ctx_idle[c] && !ost_r[c] &&
          !(out_valid_r && !out_poll_r && out_ctx_r == ctx_t'(c)) &&
          !(walk_rsp_valid && rsp_r.tag == RING_TAG_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= '0;
      fault_r <= '0;
      abort_r <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (&ch.stop_go[q]) begin
          stop_r[q] <= 1'b1;
        end
        if (&ch.fault_go[q] || (qerr_valid && qerr.qid == qid_t'(q))) begin
          fault_r[q] <= 1'b1;
        end
        if (ch.clear_go[q] && !owned[q]) begin
          stop_r[q] <= 1'b0;
          fault_r[q] <= 1'b0;
        end
      end
      for (int c = 0; c < NC; c++) begin
        if (ctx_busy[c] && (stop_r[job[c].qid] || fault_r[job[c].qid] ||
                            ((&ch.abort_go) && ch.abort_ctx == ctx_t'(c)))) begin
          abort_r[c] <= 1'b1;
        end
        if (ctx_release[c]) begin
          abort_r[c] <= 1'b0;
        end
      end
    end
  end

  // Progress counters per context
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned ROWS_W = 9;
  localparam int unsigned ENDED_W = $clog2(NC + 2);

  logic [NC-1:0][AGE_W-1:0]  age_r;
  logic [NC-1:0][WAIT_W-1:0] grant_wait_r;
  logic [NC-1:0][WAIT_W-1:0] read_wait_r;
  logic [NC-1:0][5:0]        reads_r;
  logic [NC-1:0][3:0]        passed_r;
  logic [NC-1:0][WAIT_W-1:0] fail_wait_r;
  logic [NC-1:0][2:0]        hold_wait_r;
  logic [ROWS_W-1:0]         rows_run_r;
  logic [NC-1:0][AGE_W-1:0]  rows_in_r;
  logic [NC-1:0][ENDED_W-1:0] rows_ended_r;
  logic                      rows_start;
  logic [NC-1:0]             rows_waiting;

  assign rows_start = u_rows.start;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      rows_waiting[c] = rows_req[c] && !abort_r[c] && !(rows_busy && rows_busy_ctx == ctx_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
      grant_wait_r <= '0;
      read_wait_r <= '0;
      reads_r <= '0;
      passed_r <= '0;
      fail_wait_r <= '0;
      hold_wait_r <= '0;
      rows_run_r <= '0;
      rows_in_r <= '0;
      rows_ended_r <= '0;
    end else begin
      for (int c = 0; c < NC; c++) begin
        // Cycles since the walk started, while it still walks
        age_r[c] <= ctx_active[c] ? age_r[c] + 1'b1 : '0;

        // A read request waits for its grant
        grant_wait_r[c] <= (walk_rd_req[c] && !walk_rd_grant[c]) ? grant_wait_r[c] + 1'b1 : '0;

        // From a request to the walker's next request or its next state
        read_wait_r[c] <= (ctx_active[c] && u_walk.state_r[c] == 3'd1) ?
            read_wait_r[c] + 1'b1 : '0;
        if (walk_rd_req[c] && walk_rd_grant[c] && read_wait_r[c] != '0) begin
          read_wait_r[c] <= '0;
        end

        // Reads granted in this walk
        if (alloc_valid && alloc_ctx == ctx_t'(c)) begin
          reads_r[c] <= '0;
        end else if (walk_rd_grant[c]) begin
          reads_r[c] <= reads_r[c] + 1'b1;
        end

        // Row counts started for other contexts while this one waits
        if (!rows_waiting[c]) begin
          passed_r[c] <= '0;
        end else if (rows_start && u_rows.grant_idx != ctx_t'(c)) begin
          passed_r[c] <= passed_r[c] + 1'b1;
        end

        // A failure waits for its report
        fail_wait_r[c] <= (ctx_busy[c] && !abort_r[c] && u_walk.fail_pend_r[c]) ?
            fail_wait_r[c] + 1'b1 : '0;
        hold_wait_r[c] <= (ctx_busy[c] && !abort_r[c] && u_walk.state_r[c] == 3'd5) ?
            hold_wait_r[c] + 1'b1 : '0;
      end
      for (int c = 0; c < NC; c++) begin
        // Cycles in the row phase, and row counts that ended meanwhile
        if (ctx_active[c] && u_walk.state_r[c] == 3'd2) begin
          rows_in_r[c] <= rows_in_r[c] + 1'b1;
          rows_ended_r[c] <= rows_ended_r[c] +
              ENDED_W'(rows_busy && (u_rows.abort || rows_done_valid));
        end else begin
          rows_in_r[c] <= '0;
          rows_ended_r[c] <= '0;
        end
      end
      rows_run_r <= rows_busy ? rows_run_r + 1'b1 : '0;
      if (rows_start) begin
        rows_run_r <= '0;
      end
    end
  end

  // Property terms
  logic [NC-1:0] ok_grant;
  logic [NC-1:0] ok_read;
  logic [NC-1:0] ok_reads;
  logic [NC-1:0] ok_passed;
  logic [NC-1:0] ok_fail;
  logic [NC-1:0] ok_hold;
  logic [NC-1:0] ok_walk;
  logic          ok_rows;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      ok_grant[c] = grant_wait_r[c] <= WAIT_W'(GRANT_MAX);
      ok_read[c] = read_wait_r[c] <= WAIT_W'(READ_MAX);
      ok_reads[c] = !ctx_active[c] || reads_r[c] <= 6'(READS_MAX);
      ok_passed[c] = passed_r[c] <= 4'(ROWS_OTHERS);
      ok_fail[c] = fail_wait_r[c] <= WAIT_W'(FAIL_MAX);
      ok_hold[c] = hold_wait_r[c] <= 3'(HOLD_MAX);
      ok_walk[c] = age_r[c] <= AGE_W'(WALK_MAX);
    end
    ok_rows = rows_run_r <= ROWS_W'(ROWS_JOB_MAX);
  end

  // Strengthening invariants on explicit state. Each one is proved with the bound
  // it supports, because the engine closes a bound only once the invariant holds.
  localparam int unsigned RSP_PIPE = STALL_MAX + RSP_MAX;
  localparam logic [5:0] READS_HELD = 6'(READS_MAX);

  logic [NC-1:0] inv_pos;
  logic [NC-1:0] inv_reads;
  logic [NC-1:0] inv_read;
  logic [NC-1:0] inv_port;
  logic [NC-1:0] inv_grant;
  logic [NC-1:0] inv_age;
  logic [NC-1:0] inv_ctl;

  // Whole-walk budget from the tighter grant bound: the read phase, up to two
  // other row counts and its own, then the failure report
  localparam int unsigned GRANT_REAL = STALL_MAX + (REQS - 1) * (STALL_MAX + 1);
  localparam int unsigned WAIT_REAL = RSP_PIPE + 4 + GRANT_REAL;
  localparam int unsigned READ_STEP = WAIT_REAL + 1;
  localparam int unsigned READ_END = READS_MAX * READ_STEP + WAIT_REAL + 1;
  localparam int unsigned ROWS_STEP = ROWS_JOB_MAX + 2;
  localparam int unsigned ROWS_IN_MAX = (ROWS_OTHERS + 1) * ROWS_STEP + ROWS_JOB_MAX + 1;
  localparam int unsigned AGE_ALL = READ_END + ROWS_IN_MAX + FAIL_MAX + 2;

  if (AGE_ALL > WALK_MAX) begin : g_budget
    $error("abx_fv_walk: the invariants allow a walk longer than WALK_MAX");
  end
  logic          inv_rows;
  logic [ROWS_W-1:0] rows_spent;

  // Row counter cycles spent on this job so far, at most
  always_comb begin
    rows_spent = ROWS_W'(u_rows.index_r) * ROWS_W'(DBUF_CYCLES);
    case (u_rows.state_r)
      3'd1: rows_spent = rows_spent + ROWS_W'(1);
      3'd2: rows_spent = rows_spent + ROWS_W'(2);
      3'd3: rows_spent = rows_spent + ROWS_W'(18) - ROWS_W'(u_rows.bit_r);
      3'd4: rows_spent = rows_spent + ROWS_W'(19);
      3'd5: rows_spent = rows_spent + ROWS_W'(20);
      default: ;
    endcase
    inv_rows = !rows_busy || (u_rows.state_r != 3'd7 && rows_run_r <= rows_spent &&
                              u_rows.count_r != '0 &&
                              u_rows.count_r <= 4'(MAX_DBUFS) &&
                              {1'b0, u_rows.index_r} < u_rows.count_r);
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic walking;
      logic reading;
      logic [5:0] earlier;
      logic at_port;
      logic at_rsp;
      logic at_w1;

      walking = ctx_busy[c] && !abort_r[c];
      reading = walking && u_walk.state_r[c] == 3'd1;

      // A read is requested or outstanding only while the context reads
      inv_ctl[c] = u_walk.busy_r[c] == (u_walk.state_r[c] != 3'd0) &&
          !(u_walk.rd_req_r[c] && u_walk.rd_out_r[c]) &&
          (!(u_walk.rd_req_r[c] || u_walk.rd_out_r[c]) || u_walk.state_r[c] == 3'd1);

      // Chain position within its limit, and a job that reaches the row counter has rows
      inv_pos[c] = u_walk.limit_r[c] <= 4'(MAX_CHAIN);
      if (reading && u_walk.kind_r[c] != 2'd0) begin
        inv_pos[c] = inv_pos[c] && u_walk.pos_r[c] != '0 &&
            {1'b0, u_walk.pos_r[c]} <= {1'b0, u_walk.limit_r[c]} + 5'(u_walk.kind_r[c] == 2'd2);
      end
      if (u_walk.state_r[c] == 3'd2) begin
        inv_pos[c] = inv_pos[c] && job[c].dbuf_count != '0 &&
            job[c].dbuf_count <= 4'(MAX_DBUFS);
      end

      // Reads so far: the head, then at most two for each table entry before this one
      earlier = '0;
      if (u_walk.kind_r[c] != 2'd0) begin
        earlier = 6'd2 * 6'(u_walk.pos_r[c]) - 6'd1 +
            6'(u_walk.kind_r[c] == 2'd1 && u_walk.split_r[c]);
      end
      inv_reads[c] = 1'b1;
      if (reading) begin
        inv_reads[c] = reads_r[c] <= earlier + 6'(!u_walk.rd_req_r[c]);
      end else if (walking) begin
        inv_reads[c] = reads_r[c] <= READS_HELD;
      end

      // Where the read of a walking context is, and how long it has taken
      at_port = out_valid_r && !out_poll_r && out_ctx_r == ctx_t'(c);
      at_rsp = walk_rsp_valid && rsp_r.tag == RING_TAG_W'(c);
      at_w1 = u_walk.w1_valid_r && u_walk.w1_ctx_r == ctx_t'(c);
      inv_port[c] = !ost_r[c] || (oage_r[c] != '0 && oage_r[c] <= 3'(RSP_MAX));
      for (int d = 0; d < NC; d++) begin
        if (d != c && ost_r[c] && ost_r[d]) begin
          inv_port[c] = inv_port[c] && oage_r[c] != oage_r[d];
        end
      end
      // A waiting read is granted after at most one other read of every requester,
      // each holding the port for at most STALL_MAX + 1 cycles
      inv_grant[c] = 32'(grant_wait_r[c]) <= STALL_MAX + (REQS - 1) * (STALL_MAX + 1);

      // Age of the walk, phase by phase
      inv_age[c] = 32'(age_r[c]) <= AGE_ALL;
      if (reading) begin
        inv_age[c] = inv_age[c] &&
            32'(age_r[c]) <= 32'(reads_r[c]) * READ_STEP + 32'(read_wait_r[c]);
      end else if (walking && u_walk.state_r[c] == 3'd2) begin
        inv_age[c] = inv_age[c] && 32'(age_r[c]) <= READ_END + 32'(rows_in_r[c]);
        if (rows_busy) begin
          inv_age[c] = inv_age[c] && 32'(rows_in_r[c]) <=
              32'(rows_ended_r[c]) * ROWS_STEP + 32'(rows_run_r) + 1;
        end else begin
          inv_age[c] = inv_age[c] && 32'(rows_in_r[c]) <= 32'(rows_ended_r[c]) * ROWS_STEP;
        end
        if (rows_waiting[c]) begin
          inv_age[c] = inv_age[c] &&
              32'(rows_ended_r[c]) <= 32'(passed_r[c]) + 32'(!rows_busy);
        end else begin
          inv_age[c] = inv_age[c] && 32'(rows_ended_r[c]) <= ROWS_OTHERS + 1;
        end
      end else if (walking && u_walk.state_r[c] == 3'd5) begin
        inv_age[c] = inv_age[c] && 32'(age_r[c]) <= READ_END + 32'(hold_wait_r[c]);
      end else if (walking && u_walk.fail_pend_r[c]) begin
        inv_age[c] = inv_age[c] &&
            32'(age_r[c]) <= READ_END + ROWS_IN_MAX + 1 + 32'(fail_wait_r[c]);
      end

      inv_read[c] = 1'b1;
      if (reading) begin
        if (u_walk.rd_req_r[c]) begin
          inv_read[c] = 32'(read_wait_r[c]) <= RSP_PIPE + 4 + 32'(grant_wait_r[c]);
        end else if (at_port) begin
          inv_read[c] = 32'(read_wait_r[c]) <= 1 + 32'(stall_r);
        end else if (ost_r[c]) begin
          inv_read[c] = 32'(read_wait_r[c]) <= 1 + STALL_MAX + 32'(oage_r[c]);
        end else if (at_rsp) begin
          inv_read[c] = 32'(read_wait_r[c]) <= RSP_PIPE + 2;
        end else if (at_w1) begin
          inv_read[c] = 32'(read_wait_r[c]) <= RSP_PIPE + 3;
        end else begin
          inv_read[c] = 32'(read_wait_r[c]) <= RSP_PIPE + 4;
        end
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_rows_job : assert (ok_rows && inv_rows && inv_pos == '1);
    end
  end

`ifdef ABX_FV_WALK_AGE
  // Assume the phase bounds and their invariants, which the prove task proves
  // without this assumption, so the age task only has to add them up
  always_comb begin
    if (!init_r && i_rst_n) begin
      m_phase : assume (ok_rows && inv_rows && inv_pos == '1 && ok_grant == '1 &&
                        inv_grant == '1 && ok_read == '1 && inv_read == '1 &&
                        inv_port == '1 && ok_reads == '1 && inv_reads == '1 && inv_ctl == '1 &&
                        ok_passed == '1 && ok_fail == '1 && ok_hold == '1);
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_check
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_walk : assert (ok_walk[c] && inv_age[c]);
        c_old_fail : cover (ctx_failed[c] && 32'(age_r[c]) > 30);
      end
    end
  end
`else
  for (genvar c = 0; c < NC; c++) begin : g_check
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_grant : assert (ok_grant[c] && inv_grant[c]);
        a_read : assert (ok_read[c] && inv_read[c] && inv_port == '1 && inv_grant == '1);
        a_reads : assert (ok_reads[c] && inv_reads[c] && inv_pos[c] && inv_ctl[c]);
        a_rows_fair : assert (ok_passed[c]);
        a_fail_report : assert (ok_fail[c]);
        a_hold : assert (ok_hold[c]);
        c_ready : cover (ctx_ready[c] && age_r[c] != '0);
      end
    end
  end
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_rows_job :
  assert property (rows_busy |-> ok_rows);
  i_rows :
  assert property (inv_rows);

  for (genvar c = 0; c < NC; c++) begin : g_sva
    a_grant :
    assert property (walk_rd_req[c] |-> ok_grant[c]);
    a_read :
    assert property (ctx_active[c] |-> ok_read[c]);
    a_reads :
    assert property (ctx_active[c] |-> reads_r[c] <= 6'(READS_MAX));
    a_rows_fair :
    assert property (rows_waiting[c] |-> ok_passed[c]);
    a_fail_report :
    assert property (u_walk.fail_pend_r[c] |-> ok_fail[c]);
    a_hold :
    assert property (u_walk.state_r[c] == 3'd5 |-> ok_hold[c]);
    a_walk :
    assert property (ctx_active[c] |-> ok_walk[c]);
    i_pos :
    assert property (inv_pos[c]);
    i_reads :
    assert property (inv_reads[c]);
    i_ctl :
    assert property (inv_ctl[c]);
    i_read :
    assert property (inv_read[c]);
    i_port :
    assert property (inv_port[c]);
    i_grant :
    assert property (inv_grant[c]);
    i_age :
    assert property (inv_age[c]);
    c_ready :
    cover property (ctx_ready[c] && age_r[c] != '0);
  end

  // Count the events a random run reached
  int unsigned n_ready;
  int unsigned n_failed;
  int unsigned n_aborted;
  int unsigned max_age;
  int unsigned max_reads;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_ready <= 0;
      n_failed <= 0;
      n_aborted <= 0;
      max_age <= 0;
      max_reads <= 0;
    end else begin
      n_failed <= n_failed + 32'(walk_fail_valid);
      for (int c = 0; c < NC; c++) begin
        if (ctx_ready[c] && age_r[c] != '0) begin
          n_ready <= n_ready + 1;
        end
        if (abort_r[c] && age_r[c] != '0) begin
          n_aborted <= n_aborted + 1;
        end
        if (32'(age_r[c]) > max_age) begin
          max_age <= 32'(age_r[c]);
        end
        if (32'(reads_r[c]) > max_reads) begin
          max_reads <= 32'(reads_r[c]);
        end
      end
    end
  end

  final begin
    $display("events: %0d walks ready, %0d failed, %0d aborted", n_ready, n_failed, n_aborted);
    $display("events: longest walk %0d cycles (bound %0d), most reads %0d", max_age, WALK_MAX,
             max_reads);
  end
`endif

endmodule
