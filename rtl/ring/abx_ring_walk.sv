// Chain walker contexts

module abx_ring_walk
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  ring_cfg_t    [       NUM_QUEUES-1:0]                       i_q_cfg,
    input  logic         [       NUM_QUEUES-1:0]                       i_q_stop,
    input  logic         [       NUM_QUEUES-1:0]                       i_q_fault,
    // Context allocation
    input  logic                                                       i_alloc_valid,
    input  ctx_t                                                       i_alloc_ctx,
    input  qid_t                                                       i_alloc_qid,
    input  logic         [                 15:0]                       i_alloc_head,
    input  logic         [                 63:0]                       i_alloc_head_addr,
    input  logic                                                       i_alloc_head_bad,
    // Chain reads
    output logic         [          NUM_CTX-1:0]                       o_rd_req,
    output logic         [          NUM_CTX-1:0][AXI_ADDR_W-7:0]       o_rd_block,
    input  logic         [          NUM_CTX-1:0]                       i_rd_grant,
    input  logic                                                       i_rsp_valid,
    input  ring_rd_rsp_t                                               i_rsp,
    // Row counting
    output logic         [          NUM_CTX-1:0]                       o_rows_req,
    output logic         [          NUM_CTX-1:0][ MAX_DBUFS-1:0][31:0] o_dbuf_len,
    input  logic                                                       i_rows_wr_valid,
    input  ctx_t                                                       i_rows_wr_ctx,
    input  logic         [$clog2(MAX_DBUFS)-1:0]                       i_rows_wr_index,
    input  logic         [                 15:0]                       i_rows_wr_first,
    input  logic                                                       i_rows_done_valid,
    input  ctx_t                                                       i_rows_done_ctx,
    input  logic                                                       i_rows_done_ok,
    input  logic                                                       i_rows_busy,
    input  ctx_t                                                       i_rows_busy_ctx,
    // Job table and context state
    output job_t         [          NUM_CTX-1:0]                       o_job,
    output logic         [          NUM_CTX-1:0]                       o_ctx_busy,
    output logic         [          NUM_CTX-1:0]                       o_ctx_ready,
    output logic         [          NUM_CTX-1:0]                       o_ctx_failed,
    output logic         [          NUM_CTX-1:0]                       o_ctx_active,
    output logic         [          NUM_CTX-1:0]                       o_ctx_idle,
    input  logic         [          NUM_CTX-1:0]                       i_ctx_abort,
    input  logic         [          NUM_CTX-1:0]                       i_ctx_release,
    // Failures
    output logic                                                       o_walk_fail_valid,
    output job_err_t                                                   o_walk_fail,
    output logic                                                       o_qerr_valid,
    output q_err_t                                                     o_qerr
);

  localparam int unsigned BLOCK_W = AXI_ADDR_W - 6;
  localparam int unsigned INDEX_W = $clog2(MAX_DBUFS);
  localparam int unsigned COUNT_W = $clog2(MAX_DBUFS) + 1;
  localparam logic [3:0] CHAIN_MAX = 4'(MAX_CHAIN);

  typedef enum logic [2:0] {
    CS_FREE  = 3'd0,
    CS_READ  = 3'd1,
    CS_ROWS  = 3'd2,
    CS_READY = 3'd3,
    CS_FAIL  = 3'd4,
    CS_HOLD  = 3'd5
  } ctx_state_e;

  typedef enum logic [1:0] {
    RK_HEAD  = 2'd0,
    RK_CHAIN = 2'd1,
    RK_CMD   = 2'd2
  } read_kind_e;

  // Per-context walk state
  ctx_state_e [NUM_CTX-1:0] state_r;
  read_kind_e [NUM_CTX-1:0] kind_r;
  logic [NUM_CTX-1:0] rd_req_r;
  logic [NUM_CTX-1:0] rd_out_r;
  logic [NUM_CTX-1:0][BLOCK_W-1:0] rd_block_r;
  logic [NUM_CTX-1:0][5:0] rd_offset_r;
  logic [NUM_CTX-1:0] split_r;
  logic [NUM_CTX-1:0][127:0] stash_r;
  logic [NUM_CTX-1:0][3:0] pos_r;
  logic [NUM_CTX-1:0] indirect_r;
  logic [NUM_CTX-1:0][3:0] limit_r;
  logic [NUM_CTX-1:0][16:0] bound_r;
  logic [NUM_CTX-1:0][63:0] table_r;
  logic [NUM_CTX-1:0][63:20] table_high_next_r;
  logic [NUM_CTX-1:0][63:0] cmd_addr_r;
  logic [NUM_CTX-1:0] cmd_len_ok_r;
  logic [NUM_CTX-1:0][MAX_DBUFS-1:0][31:0] dbuf_len_r;
  logic [NUM_CTX-1:0] fail_pend_r;
  status_e [NUM_CTX-1:0] fail_code_r;
  logic [NUM_CTX-1:0][7:0] fail_detail_r;
  logic [NUM_CTX-1:0] busy_r;
  job_t [NUM_CTX-1:0] job_r;

  // Failure report register
  logic [NUM_CTX-1:0] fail_grant;
  ctx_t fail_grant_idx;
  logic fail_grant_valid;
  logic fail_grant_load;
  logic fail_valid_r;
  job_err_t fail_r;

  // Chain reads leave when granted, and wait while their queue is stopped or faulted
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_req
    assign o_rd_req[c] = rd_req_r[c] && !i_ctx_abort[c] && !i_q_stop[job_r[c].qid] &&
        !i_q_fault[job_r[c].qid];
    assign o_rd_block[c] = rd_block_r[c];
  end

  // Response stage 1: cut the 16-byte descriptor out of the block
  ctx_t rsp_ctx;
  logic [5:0] rsp_offset;
  logic [127:0] rsp_window;
  logic [127:0] rsp_desc;
  logic rsp_take;
  logic [3:0] cmd_detail;

  assign rsp_ctx = i_rsp.tag[CTX_W-1:0];
  assign rsp_offset = rd_offset_r[rsp_ctx];
  // Byte b of the window is byte offset + b of the block, wrapping at 64
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      rsp_window[8*b+:8] = i_rsp.data[8*(6'(rsp_offset+6'(b)))+:8];
    end
  end

  // The second block of a split table entry supplies its bytes from 64 - offset on
  always_comb begin
    rsp_desc = rsp_window;
    if (split_r[rsp_ctx]) begin
      for (int b = 0; b < 16; b++) begin
        if (7'(b) + {1'b0, rsp_offset} < 7'd64) begin
          rsp_desc[8*b+:8] = stash_r[rsp_ctx][8*b+:8];
        end
      end
    end
  end

  cmd_t rsp_cmd;

  assign rsp_cmd = cmd_t'(i_rsp.data);

  abx_ring_cmd_check u_cmd_check (
      .i_m       (rsp_cmd.m),
      .i_n       (rsp_cmd.n),
      .i_k       (rsp_cmd.k),
      .i_in_fmt  (rsp_cmd.fmt.in_fmt),
      .i_trans_a (rsp_cmd.fmt.trans_a),
      .i_trans_b (rsp_cmd.fmt.trans_b),
      .i_out_fmt (rsp_cmd.fmt.out_fmt),
      .i_act     (rsp_cmd.fmt.act),
      .i_bias_en (rsp_cmd.fmt.bias_en),
      .i_scale_en(rsp_cmd.fmt.scale_en),
      .i_reserved(rsp_cmd.fmt.reserved),
      .i_lda     (rsp_cmd.lda),
      .i_ldb     (rsp_cmd.ldb),
      .i_ldd     (rsp_cmd.ldd),
      .o_detail  (cmd_detail)
  );

  assign rsp_take = i_rsp_valid && busy_r[rsp_ctx] && !i_ctx_abort[rsp_ctx] &&
      !i_q_stop[job_r[rsp_ctx].qid];

  logic w1_valid_r;
  ctx_t w1_ctx_r;
  logic w1_err_r;
  desc_t w1_desc_r;
  logic [3:0] w1_detail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w1_ctx_r <= '0;
      w1_err_r <= 1'b0;
      w1_desc_r <= '0;
      w1_detail_r <= '0;
    end else begin
      w1_valid_r <= rsp_take;
      w1_ctx_r <= rsp_ctx;
      w1_err_r <= i_rsp.err;
      w1_desc_r <= desc_t'(rsp_desc);
      w1_detail_r <= cmd_detail;
    end
  end

  // Response stage 2: chain checks, the first failure wins
  ctx_t c2;
  qid_t q2;
  desc_t d2;
  read_kind_e kind2;
  logic [16:0] qsize2;
  logic [3:0] pos2;
  logic [3:0] limit2;
  logic [16:0] bound2;
  logic [63:0] base2;
  logic [63:20] base_high_next2;
  logic [16:0] next_low2;
  logic [63:0] next_addr2;
  logic [27:0] entries2;
  logic w2_take;

  logic do_fail;
  status_e fail_code;
  logic [7:0] fail_detail;
  logic do_qerr;
  logic do_read;
  read_kind_e read_kind;
  logic [63:0] read_addr;
  logic read_split;
  logic [3:0] read_pos;
  logic do_indirect;
  logic do_stash;
  logic do_cmd_record;
  logic do_dbuf_record;
  logic do_status;
  logic do_rows;

  assign c2 = w1_ctx_r;
  assign q2 = job_r[c2].qid;
  assign d2 = w1_desc_r;
  assign kind2 = kind_r[c2];
  assign qsize2 = i_q_cfg[q2].size;
  assign entries2 = d2.len[31:4];
  assign w2_take = w1_valid_r && !i_ctx_abort[c2] && !i_q_stop[q2] && state_r[c2] == CS_READ;

  // Position, limit and index bound of this descriptor
  always_comb begin
    if (kind2 == RK_HEAD) begin
      pos2 = 4'd1;
      limit2 = i_q_cfg[q2].chain_limit;
      bound2 = qsize2;
      base2 = i_q_cfg[q2].desc_addr;
      base_high_next2 = i_q_cfg[q2].desc_high_next;
    end else begin
      pos2 = pos_r[c2];
      limit2 = limit_r[c2];
      bound2 = bound_r[c2];
      base2 = indirect_r[c2] ? table_r[c2] : i_q_cfg[q2].desc_addr;
      base_high_next2 = indirect_r[c2] ? table_high_next_r[c2] : i_q_cfg[q2].desc_high_next;
    end
  end

  // Next descriptor at base + 16 next
  assign next_low2 = {1'b0, base2[19:4]} + {1'b0, d2.next};
  assign next_addr2 = {next_low2[16] ? base_high_next2 : base2[63:20], next_low2[15:0], base2[3:0]};

  always_comb begin
    do_fail = 1'b0;
    fail_code = ST_OK;
    fail_detail = '0;
    do_qerr = 1'b0;
    do_read = 1'b0;
    read_kind = RK_CHAIN;
    read_addr = next_addr2;
    read_split = 1'b0;
    read_pos = pos2 + 4'd1;
    do_indirect = 1'b0;
    do_stash = 1'b0;
    do_cmd_record = 1'b0;
    do_dbuf_record = 1'b0;
    do_status = 1'b0;
    do_rows = 1'b0;

    if (w1_err_r) begin
      // Descriptor-table errors fault the queue, indirect and command errors the job
      if (kind2 == RK_CMD) begin
        do_fail = 1'b1;
        fail_code = ST_READ_ERROR;
        fail_detail = 8'd1;
      end else if (kind2 == RK_CHAIN && indirect_r[c2]) begin
        do_fail = 1'b1;
        fail_code = ST_READ_ERROR;
        fail_detail = 8'd8;
      end else begin
        do_qerr = 1'b1;
      end
    end else if (kind2 == RK_CMD) begin
      if (w1_detail_r != '0) begin
        do_fail = 1'b1;
        fail_code = ST_CMD_INVALID;
        fail_detail = 8'(w1_detail_r);
      end else if (job_r[c2].dbuf_count == '0) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_DBUF;
      end else begin
        do_rows = 1'b1;
      end
    end else if (kind2 == RK_CHAIN && !split_r[c2] && rd_offset_r[c2] > 6'd48) begin
      // Table entry runs into the next block
      do_stash = 1'b1;
      do_read = 1'b1;
      read_addr = {rd_block_r[c2] + 1'b1, rd_offset_r[c2]};
      read_split = 1'b1;
      read_pos = pos_r[c2];
    end else if (kind2 == RK_HEAD && (d2.flags & DESC_F_INDIRECT) != '0) begin
      if ((d2.flags & DESC_F_NEXT) != '0 || d2.len == '0 || d2.len[3:0] != '0) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_INDIRECT;
      end else begin
        do_indirect = 1'b1;
        do_read = 1'b1;
        read_addr = d2.addr;
        read_pos = 4'd1;
      end
    end else begin
      do_cmd_record  = pos2 == 4'd1;
      do_dbuf_record = pos2 >= 4'd2 && pos2 < 4'(MAX_DBUFS + 2);
      if ((d2.flags & DESC_F_INDIRECT) != '0) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_INDIRECT;
      end else if ((pos2 == 4'd1) == ((d2.flags & DESC_F_WRITE) != '0)) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_DIRECTION;
      end else if ((d2.flags & DESC_F_NEXT) == '0) begin
        // End of chain: length, alignment, then the command read
        if (pos2 == 4'd1) begin
          do_fail   = 1'b1;
          fail_code = ST_CHAIN_SHORT;
        end else begin
          do_status = 1'b1;
          if (!cmd_len_ok_r[c2] || d2.len < 32'd16) begin
            do_fail   = 1'b1;
            fail_code = ST_CHAIN_SHORT;
          end else if (cmd_addr_r[c2][5:0] != '0) begin
            do_fail   = 1'b1;
            fail_code = ST_CMD_ALIGN;
          end else begin
            do_read   = 1'b1;
            read_kind = RK_CMD;
            read_addr = cmd_addr_r[c2];
          end
        end
      end else if (pos2 == limit2) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_LENGTH;
      end else if ({1'b0, d2.next} >= bound2) begin
        do_fail   = 1'b1;
        fail_code = ST_CHAIN_INDEX;
      end else begin
        do_read = 1'b1;
      end
    end
  end

  assign o_qerr_valid = w1_valid_r && !i_ctx_abort[c2] && !i_q_stop[q2] &&
      state_r[c2] == CS_READ && w1_err_r && do_qerr;
  always_comb begin
    o_qerr = '0;
    o_qerr.qid = q2;
    o_qerr.code = LOG_RING_READ_ERROR;
    o_qerr.addr = {rd_block_r[c2], 6'd0};
  end

  // Context registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_CTX{CS_FREE}};
      kind_r <= {NUM_CTX{RK_HEAD}};
      rd_req_r <= '0;
      rd_out_r <= '0;
      rd_block_r <= '0;
      rd_offset_r <= '0;
      split_r <= '0;
      stash_r <= '0;
      pos_r <= '0;
      indirect_r <= '0;
      limit_r <= '0;
      bound_r <= '0;
      table_r <= '0;
      table_high_next_r <= '0;
      cmd_addr_r <= '0;
      cmd_len_ok_r <= '0;
      dbuf_len_r <= '0;
      fail_pend_r <= '0;
      fail_code_r <= {NUM_CTX{ST_OK}};
      fail_detail_r <= '0;
      busy_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        job_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        // Start a walk at the head
        if (i_alloc_valid && i_alloc_ctx == ctx_t'(c)) begin
          busy_r[c] <= 1'b1;
          job_r[c].qid <= i_alloc_qid;
          job_r[c].head <= i_alloc_head;
          job_r[c].status_valid <= 1'b0;
          job_r[c].status_addr <= '0;
          job_r[c].dbuf_count <= '0;
          kind_r[c] <= RK_HEAD;
          split_r[c] <= 1'b0;
          indirect_r[c] <= 1'b0;
          rd_block_r[c] <= i_alloc_head_addr[63:6];
          rd_offset_r[c] <= i_alloc_head_addr[5:0];
          if (i_alloc_head_bad) begin
            state_r[c] <= CS_FAIL;
            fail_pend_r[c] <= 1'b1;
            fail_code_r[c] <= ST_CHAIN_INDEX;
            fail_detail_r[c] <= '0;
          end else begin
            state_r[c]  <= CS_READ;
            rd_req_r[c] <= 1'b1;
          end
        end

        // Read handed to the port, and its response
        if (i_rd_grant[c]) begin
          rd_req_r[c] <= 1'b0;
          rd_out_r[c] <= 1'b1;
        end
        if (i_rsp_valid && rsp_ctx == ctx_t'(c)) begin
          rd_out_r[c] <= 1'b0;
        end

        // Command block straight into the job table
        if (rsp_take && rsp_ctx == ctx_t'(c) && kind_r[c] == RK_CMD && !i_rsp.err) begin
          job_r[c].cmd <= rsp_cmd;
        end

        // Outcome of a chain response
        if (w2_take && c2 == ctx_t'(c)) begin
          if (do_fail) begin
            state_r[c] <= CS_FAIL;
            fail_pend_r[c] <= 1'b1;
            fail_code_r[c] <= fail_code;
            fail_detail_r[c] <= fail_detail;
          end
          if (do_qerr) begin
            state_r[c] <= CS_HOLD;
          end
          if (do_read) begin
            rd_req_r[c] <= 1'b1;
            kind_r[c] <= read_kind;
            rd_block_r[c] <= read_addr[63:6];
            rd_offset_r[c] <= read_addr[5:0];
            split_r[c] <= read_split;
            pos_r[c] <= read_pos;
          end
          if (do_stash) begin
            stash_r[c] <= d2;
          end
          if (kind2 == RK_HEAD && !do_indirect) begin
            limit_r[c] <= limit2;
            bound_r[c] <= bound2;
          end
          if (do_indirect) begin
            indirect_r[c] <= 1'b1;
            table_r[c] <= d2.addr;
            table_high_next_r[c] <= d2.addr[63:20] + 44'd1;
            limit_r[c] <= (entries2 > 28'(MAX_CHAIN)) ? CHAIN_MAX : entries2[3:0];
            bound_r[c] <= (entries2 > 28'h10000) ? 17'h10000 : entries2[16:0];
          end
          if (do_cmd_record) begin
            cmd_addr_r[c]   <= d2.addr;
            cmd_len_ok_r[c] <= d2.len == 32'd64;
          end
          if (do_dbuf_record) begin
            job_r[c].dbuf[INDEX_W'(pos2-4'd2)].addr <= d2.addr;
            dbuf_len_r[c][INDEX_W'(pos2-4'd2)] <= d2.len;
          end
          if (do_status) begin
            job_r[c].status_valid <= d2.len >= 32'd16;
            job_r[c].status_addr  <= d2.addr;
            job_r[c].dbuf_count   <= COUNT_W'(pos2 - 4'd2);
          end
          if (do_rows) begin
            state_r[c] <= CS_ROWS;
          end
        end

        // First rows of the D descriptors, then the verdict
        if (i_rows_wr_valid && i_rows_wr_ctx == ctx_t'(c)) begin
          job_r[c].dbuf[i_rows_wr_index].first_row <= i_rows_wr_first;
        end
        if (i_rows_done_valid && i_rows_done_ctx == ctx_t'(c)) begin
          if (i_rows_done_ok) begin
            state_r[c] <= CS_READY;
          end else begin
            state_r[c] <= CS_FAIL;
            fail_pend_r[c] <= 1'b1;
            fail_code_r[c] <= ST_CHAIN_DBUF;
            fail_detail_r[c] <= '0;
          end
        end

        // Failure reported, or dropped for an aborted job
        if ((fail_grant_load && fail_grant[c]) || i_ctx_abort[c]) begin
          fail_pend_r[c] <= 1'b0;
        end
        // A killed read gives no response
        if (i_ctx_abort[c]) begin
          rd_req_r[c] <= 1'b0;
          rd_out_r[c] <= 1'b0;
        end

        if (i_ctx_release[c]) begin
          busy_r[c] <= 1'b0;
          state_r[c] <= CS_FREE;
          rd_req_r[c] <= 1'b0;
          rd_out_r[c] <= 1'b0;
          fail_pend_r[c] <= 1'b0;
        end
      end
    end
  end

  // Walk failures, one a cycle
  assign fail_grant_load = 1'b1;

  abx_rr_arb #(
      .N(NUM_CTX)
  ) u_fail_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fail_pend_r & ~i_ctx_abort),
      .i_accept   (fail_grant_load),
      .o_grant    (fail_grant),
      .o_grant_idx(fail_grant_idx),
      .o_valid    (fail_grant_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_valid_r <= 1'b0;
      fail_r <= '0;
    end else begin
      fail_valid_r <= fail_grant_valid;
      fail_r.ctx <= fail_grant_idx;
      fail_r.code <= fail_code_r[fail_grant_idx];
      fail_r.detail <= fail_detail_r[fail_grant_idx];
      case (fail_code_r[fail_grant_idx])
        ST_READ_ERROR: fail_r.addr <= {rd_block_r[fail_grant_idx], 6'd0};
        ST_CMD_ALIGN: fail_r.addr <= cmd_addr_r[fail_grant_idx];
        default: fail_r.addr <= '0;
      endcase
    end
  end

  assign o_walk_fail_valid = fail_valid_r;
  assign o_walk_fail = fail_r;

  // Context state for dispatch, idle flags and the row counter
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_state
    logic walking;
    logic held;

    assign walking = state_r[c] == CS_READ || state_r[c] == CS_ROWS || state_r[c] == CS_HOLD ||
        fail_pend_r[c];
    assign held = (w1_valid_r && w1_ctx_r == ctx_t'(c)) ||
        (i_rows_busy && i_rows_busy_ctx == ctx_t'(c));

    assign o_ctx_busy[c] = busy_r[c];
    assign o_ctx_ready[c] = state_r[c] == CS_READY;
    // A failed job stops holding back later ones once its failure is reported
    assign o_ctx_failed[c] = state_r[c] == CS_FAIL && !fail_pend_r[c];
    assign o_ctx_active[c] = busy_r[c] && !i_ctx_abort[c] && walking;
    assign o_ctx_idle[c] = !held && (i_ctx_abort[c] || !walking);
    assign o_rows_req[c] = state_r[c] == CS_ROWS && !i_ctx_abort[c];
  end

  assign o_job = job_r;
  assign o_dbuf_len = dbuf_len_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_assert
    // A context is never allocated twice
    assert property (i_alloc_valid && i_alloc_ctx == ctx_t'(c) |-> !busy_r[c]);
    assert property (i_ctx_release[c] |-> busy_r[c]);
    assert property (i_ctx_abort[c] |-> busy_r[c]);
    // One outstanding read per context
    assert property (i_rd_grant[c] |-> o_rd_req[c] && !rd_out_r[c]);
    assert property (rd_req_r[c] |-> !rd_out_r[c]);
    assert property (i_rsp_valid && rsp_ctx == ctx_t'(c) |-> rd_out_r[c] || i_ctx_abort[c] ||
                     !busy_r[c] || i_q_stop[job_r[c].qid]);
    assert property (rd_req_r[c] || rd_out_r[c] |-> state_r[c] == CS_READ);
    // Release only after the walk has settled
    assert property (i_ctx_release[c] |-> o_ctx_idle[c]);
  end

  assert property ($onehot0(i_rd_grant));
  assert property (w2_take |-> !(do_fail && do_read) && !(do_qerr && do_read));
`endif

endmodule : abx_ring_walk
