// Accumulator

module abx_acc
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_pass_valid,
    output logic                      o_pass_ready,
    input  pass_t                     i_pass,
    input  logic                      i_feed_ready,
    input  logic                      i_skip_valid,
    input  logic     [PASS_SEQ_W-1:0] i_skip_seq,
    input  drain_t   [ARRAY_ROWS-1:0] i_drain,
    input  chk_t     [ARRAY_ROWS-1:0] i_chk,
    input  arr_err_t                  i_arr_err,
    input  logic                      i_mx_valid,
    input  mx_blk_t                   i_mx,
    output logic                      o_sp_valid,
    input  logic                      i_sp_ready,
    output sp_req_t                   o_sp_req,
    input  logic                      i_sp_rsp_valid,
    input  sp_rsp_t                   i_sp_rsp,
    output logic                      o_pass_done_valid,
    output logic     [ PASS_ID_W-1:0] o_pass_done_id,
    output logic                      o_pass_done_bad,
    output logic                      o_out_valid,
    input  logic                      i_out_ready,
    output acc_out_t                  o_out,
    input  logic     [   NUM_CTX-1:0] i_ctx_abort,
    output logic     [   NUM_CTX-1:0] o_ctx_idle,
    output logic                      o_err_valid,
    output job_err_t                  o_err,
    output logic                      o_cnt_cksum
);

  localparam int unsigned BEATS = (ARRAY_COLS + POST_LANES - 1) / POST_LANES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned SETTLE_W = $clog2(ERR_SETTLE + 1);
  localparam int unsigned OUT_W = $clog2(SPAD_RD_LAT + 2);
  localparam int unsigned SUM_GROUPS = (LINE_VALS + 3) / 4;
  localparam int unsigned PENDING_W = $clog2(2 * SLOTS + 1);

  typedef enum logic [2:0] {
    SL_FREE   = 3'd0,
    SL_RUN    = 3'd1,
    SL_SETTLE = 3'd2,
    SL_WAIT   = 3'd3,
    SL_WRITE  = 3'd4,
    SL_STREAM = 3'd5,
    SL_DONE   = 3'd6,
    SL_OPEN   = 3'd7
  } slot_state_e;

  // Slots, one per tile buffer
  slot_state_e [     SLOTS-1:0]                                state_r;
  pass_t       [     SLOTS-1:0]                                pass_r;
  logic        [     SLOTS-1:0][ SETTLE_W-1:0]                 settle_r;
  logic        [     SLOTS-1:0]                                arr_bad_r;
  logic        [     SLOTS-1:0]                                failed_r;
  logic        [     SLOTS-1:0]                                aborted_r;
  logic        [     SLOTS-1:0]                                skipped_r;
  logic        [     SLOTS-1:0]                                bad_r;
  logic        [     SLOTS-1:0]                                err_sent_r;
  slot_idx_t                                                   next_r;
  slot_idx_t                                                   head_r;
  logic        [     SLOTS-1:0]                                slot_aborted;
  logic                                                        accept;

  // Lanes
  lane_slot_t  [     SLOTS-1:0]                                lane_slot;
  logic        [     SLOTS-1:0]                                lane_start;
  logic        [     SLOTS-1:0]                                lane_release;
  logic        [ARRAY_ROWS-1:0][    SLOTS-1:0]                 lane_done;
  logic        [ARRAY_ROWS-1:0][    SLOTS-1:0]                 lane_bad;
  entry_t      [ARRAY_ROWS-1:0][    SLOTS-1:0][ARRAY_COLS-1:0] lane_buf;
  logic        [ARRAY_ROWS-1:0][COL_IDX_W-1:0]                 lane_col;
  logic        [ARRAY_ROWS-1:0][ MX_PTR_W-1:0]                 lane_mx_ptr;
  logic        [     SLOTS-1:0]                                all_done_r;
  logic        [     SLOTS-1:0]                                any_bad_r;

  // Preload
  logic                                                        pre_active_r;
  logic                                                        pre_early_r;
  logic                                                        pre_ready_r;
  logic                                                        early_need;
  logic                                                        early_start;
  logic        [     SLOTS-1:0]                                lane_pre_begin;
  slot_idx_t                                                   pre_slot_r;
  logic        [ ROW_LINES-1:0][      ROW_W:0]                 pre_row_r;
  logic        [     OUT_W-1:0]                                pre_out_r;
  logic                                                        pre_more;
  logic        [LINE_IDX_W-1:0]                                pre_line;
  logic        [       ROW_W:0]                                pre_row;
  logic                                                        pre_req;
  logic                                                        pre_take;

  // Scratchpad responses
  logic                                                        rsp_expect;
  slot_idx_t                                                   rsp_slot;
  logic        [     ROW_W-1:0]                                rsp_row;
  logic        [LINE_IDX_W-1:0]                                rsp_line;
  logic                                                        rsp_write;
  logic        [ LINE_VALS-1:0][         31:0]                 rsp_data;

  // Preload row sums
  logic                                                        sum1_valid_r;
  slot_idx_t                                                   sum1_slot_r;
  logic        [     ROW_W-1:0]                                sum1_row_r;
  logic        [SUM_GROUPS-1:0][         31:0]                 sum1_part_r;
  logic                                                        sum2_valid_r;
  slot_idx_t                                                   sum2_slot_r;
  logic        [     ROW_W-1:0]                                sum2_row_r;
  logic        [          31:0]                                sum2_total_r;

  // Writeback and stream of the head slot
  logic        [       ROW_W:0]                                wb_row_r;
  logic        [LINE_IDX_W-1:0]                                wb_line_r;
  logic                                                        wb_req;
  logic                                                        wb_take;
  logic                                                        wb_last;
  logic        [       ROW_W:0]                                st_row_r;
  logic        [    BEAT_W-1:0]                                st_beat_r;
  logic                                                        st_last;
  logic                                                        st_row_last;
  logic                                                        out_presented_r;
  logic                                                        sp_presented_r;
  logic                                                        sp_was_wb_r;
  logic                                                        head_out;
  logic        [       ROW_W:0]                                rd_row_r;
  logic                                                        row_valid_r;
  entry_t      [ARRAY_COLS-1:0]                                row_r;
  logic                                                        row_load;
  logic                                                        row_pop;

  // MX records
  mx_blk_t     [  MX_DEPTH-1:0]                                mx_r;
  logic        [  MX_DEPTH-1:0]                                mx_valid_r;
  logic        [  MX_PTR_W-1:0]                                mx_wr_r;
  logic        [  MX_PTR_W-1:0]                                mx_free_r;
  col_scale_t  [ARRAY_ROWS-1:0]                                col_chain;
  col_scale_t  [ARRAY_ROWS-1:1]                                col_chain_r;

  // Pass done and errors
  logic                                                        done_fire;
  logic        [     SLOTS-1:0]                                err_want;
  logic        [     SLOTS-1:0]                                parity_hit;
  logic        [ PENDING_W-1:0]                                cksum_pending_r;
  logic        [     SLOTS-1:0]                                cksum_hit;

  function automatic logic is_fp(fmt_in_e fmt);
    return FP_ENABLE && (fmt == FMT_E4M3 || fmt == FMT_MXFP4);
  endfunction

  // Blocks of 32 K in a pass, one for integer passes
  function automatic logic [BLOCK_W-1:0] pass_blocks(fmt_in_e fmt, logic [KSTEP_W-1:0] k_len);
    logic [KSTEP_W:0] rounded;
    rounded = {1'b0, k_len} + (KSTEP_W + 1)'(31);
    return is_fp(fmt) ? BLOCK_W'(rounded >> 5) : BLOCK_W'(1);
  endfunction

  function automatic line_addr_t psum_line(logic [TILE_W-1:0] tile, logic [ROW_W-1:0] row,
                                           logic [LINE_IDX_W-1:0] line);
    return line_addr_t'(PSUM_BASE + int'(tile) * PSUM_TILE_LINES + int'(row) * PSUM_ROW_LINES +
                        int'(line));
  endfunction

  // FP blocks drain every 32 cycles from the start of a pass, faster than a refused preload
  // can follow, so an FP pass after the first K step is preloaded before it is accepted. An
  // integer pass drains once at its end, and its lanes hold that row while the preload ends.
  assign early_need = i_pass_valid && is_fp(
      i_pass.fmt
  ) && !i_pass.first_k && !i_ctx_abort[i_pass.ctx];
  assign early_start = early_need && state_r[next_r] == SL_FREE && !pre_active_r && !pre_ready_r;

  // Accept a pass into the next slot when no preload is under way
  assign o_pass_ready = i_rst_n && state_r[next_r] == SL_FREE && !pre_active_r &&
      (!early_need || pre_ready_r);
  assign accept = i_pass_valid && o_pass_ready && i_feed_ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_aborted[s] = state_r[s] != SL_FREE && (aborted_r[s] || i_ctx_abort[pass_r[s].ctx]);
      lane_start[s] = accept && next_r == slot_idx_t'(s);
      lane_pre_begin[s] = early_start && next_r == slot_idx_t'(s);
      lane_slot[s].active = state_r[s] != SL_FREE;
      lane_slot[s].skipped = skipped_r[s];
      lane_slot[s].seq = pass_r[s].id[PASS_SEQ_W-1:0];
      lane_slot[s].is_fp = is_fp(pass_r[s].fmt);
      lane_slot[s].mxfp4 = pass_r[s].fmt == FMT_MXFP4;
      lane_slot[s].blocks = pass_blocks(pass_r[s].fmt, pass_r[s].k_len);
    end
  end

  // Lanes
  for (genvar r = 0; r < ARRAY_ROWS; r++) begin : g_lane
    row_scale_t [MX_DEPTH-1:0] row_scale;
    logic                      start_loaded;
    logic                      start_keep;
    logic                      pre_valid;
    logic                      pre_sum_valid;

    for (genvar e = 0; e < MX_DEPTH; e++) begin : g_entry
      assign row_scale[e].valid = mx_valid_r[e];
      assign row_scale[e].scale = mx_r[e].scale_a[r];
      assign row_scale[e].nan = mx_r[e].nan_a[r];
      assign row_scale[e].seq = mx_r[e].pass_seq;
      assign row_scale[e].pass_last = mx_r[e].pass_last;
    end

    assign start_loaded = i_pass.first_k || (ROW_W + 1)'(r) >= i_pass.rows;
    assign start_keep = pre_ready_r && (ROW_W + 1)'(r) < i_pass.rows;
    assign pre_valid = rsp_write && rsp_row == ROW_W'(r);
    assign pre_sum_valid = sum2_valid_r && sum2_row_r == ROW_W'(r);

    abx_acc_lane u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_slot         (lane_slot),
        .i_start        (lane_start),
        .i_start_loaded (start_loaded),
        .i_start_keep   (start_keep),
        .i_pre_begin    (lane_pre_begin),
        .i_release_loads(lane_release),
        .i_pre_valid    (pre_valid),
        .i_pre_slot     (rsp_slot),
        .i_pre_line     (rsp_line),
        .i_pre_data     (rsp_data),
        .i_pre_sum_valid(pre_sum_valid),
        .i_pre_sum_slot (sum2_slot_r),
        .i_pre_sum      (sum2_total_r),
        .i_drain        (i_drain[r]),
        .i_chk          (i_chk[r]),
        .i_col_scale    (col_chain[r]),
        .i_row_scale    (row_scale),
        .o_col          (lane_col[r]),
        .o_mx_ptr       (lane_mx_ptr[r]),
        .o_done         (lane_done[r]),
        .o_bad          (lane_bad[r]),
        .o_buf          (lane_buf[r])
    );
  end

  // Gather lane status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_done_r <= '0;
      any_bad_r  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        all_done_r[s] <= !lane_start[s];
        any_bad_r[s]  <= 1'b0;
        for (int r = 0; r < ARRAY_ROWS; r++) begin
          if (!lane_done[r][s]) begin
            all_done_r[s] <= 1'b0;
          end
          if (lane_bad[r][s]) begin
            any_bad_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Queue MX records until the last lane has drained their block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mx_valid_r <= '0;
      mx_wr_r <= '0;
      mx_free_r <= '0;
    end else begin
      if (lane_mx_ptr[ARRAY_ROWS-1] != mx_free_r) begin
        mx_valid_r[mx_free_r] <= 1'b0;
        mx_free_r <= mx_free_r + 1'b1;
      end
      if (i_mx_valid) begin
        mx_valid_r[mx_wr_r] <= 1'b1;
        mx_wr_r <= mx_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mx_valid) begin
      mx_r[mx_wr_r] <= i_mx;
    end
  end

  // Send column scales down the lanes one row a cycle, in step with the drain skew
  assign col_chain[0].valid = mx_valid_r[lane_mx_ptr[0]];
  assign col_chain[0].col   = lane_col[0];
  assign col_chain[0].scale = mx_r[lane_mx_ptr[0]].scale_b[lane_col[0]];
  assign col_chain[0].nan   = mx_r[lane_mx_ptr[0]].nan_b[lane_col[0]];

  for (genvar r = 1; r < ARRAY_ROWS; r++) begin : g_chain
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_chain_r[r] <= '0;
      end else begin
        col_chain_r[r] <= col_chain[r-1];
      end
    end
    assign col_chain[r] = col_chain_r[r];
  end

  // Pick the preload line with the earliest drain; row r drains r cycles after row 0
  always_comb begin
    pre_more = 1'b0;
    pre_line = '0;
    pre_row  = '0;
    for (int h = ROW_LINES - 1; h >= 0; h--) begin
      if (pre_row_r[h] < pass_r[pre_slot_r].rows &&
          (!pre_more || int'(pre_row_r[h]) + h * LINE_VALS <= int'(pre_row) + int'(pre_line) * LINE_VALS)) begin
        pre_more = 1'b1;
        pre_line = LINE_IDX_W'(h);
        pre_row  = pre_row_r[h];
      end
    end
  end

  assign pre_req = pre_active_r && pre_more && !slot_aborted[pre_slot_r];
  assign wb_req  = state_r[head_r] == SL_WRITE && row_valid_r && !slot_aborted[head_r];

  // Hold a presented request; otherwise preload reads go before writeback
  logic sp_use_wb;

  assign sp_use_wb = sp_presented_r ? sp_was_wb_r : !pre_req;
  assign o_sp_valid = sp_presented_r || (sp_use_wb ? wb_req : pre_req);
  assign pre_take = o_sp_valid && i_sp_ready && !sp_use_wb;
  assign wb_take = o_sp_valid && i_sp_ready && sp_use_wb;

  always_comb begin
    o_sp_req = '0;
    if (sp_use_wb) begin
      o_sp_req.we = 1'b1;
      o_sp_req.cw_en = '1;
      o_sp_req.addr = psum_line(pass_r[head_r].tile, wb_row_r[ROW_W-1:0], wb_line_r);
      for (int v = 0; v < LINE_VALS; v++) begin
        o_sp_req.wdata[32*v+:32] = row_r[int'(wb_line_r)*LINE_VALS+v][31:0];
      end
    end else begin
      o_sp_req.addr = psum_line(pass_r[pre_slot_r].tile, pre_row[ROW_W-1:0], pre_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_presented_r <= 1'b0;
      sp_was_wb_r <= 1'b0;
    end else begin
      sp_presented_r <= o_sp_valid && !i_sp_ready;
      sp_was_wb_r <= sp_use_wb;
    end
  end

  // Walk the preload; an aborted preload stops and frees the lanes
  logic pre_issue_done;

  assign pre_issue_done = !pre_more || slot_aborted[pre_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_active_r <= 1'b0;
      pre_early_r <= 1'b0;
      pre_ready_r <= 1'b0;
      pre_slot_r <= '0;
      pre_row_r <= '0;
      pre_out_r <= '0;
    end else begin
      pre_out_r <= pre_out_r + OUT_W'(pre_take) - OUT_W'(rsp_expect);
      if (accept) begin
        pre_ready_r <= 1'b0;
      end
      if (early_start || (accept && !i_pass.first_k && !pre_ready_r)) begin
        pre_active_r <= 1'b1;
        pre_early_r <= early_start;
        pre_slot_r <= next_r;
        pre_row_r <= '0;
      end else if (pre_active_r) begin
        if (pre_take) begin
          pre_row_r[pre_line] <= pre_row_r[pre_line] + 1'b1;
        end
        if (pre_issue_done && !sp_presented_r && pre_out_r == '0 && !pre_take) begin
          pre_active_r <= 1'b0;
          pre_ready_r  <= pre_early_r;
        end
      end
    end
  end

  always_comb begin
    lane_release = '0;
    if (pre_active_r && slot_aborted[pre_slot_r]) begin
      lane_release[pre_slot_r] = 1'b1;
    end
  end

  // Match read data to its request
  abx_pipe #(
      .WIDTH (SLOT_W + ROW_W + LINE_IDX_W),
      .STAGES(SPAD_RD_LAT)
  ) u_rsp_track (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pre_take),
      .i_data ({pre_slot_r, pre_row[ROW_W-1:0], pre_line}),
      .o_valid(rsp_expect),
      .o_data ({rsp_slot, rsp_row, rsp_line})
  );

  assign rsp_write = rsp_expect && !slot_aborted[rsp_slot];
  assign rsp_data  = i_sp_rsp.rdata;

  // Sum each preloaded line for the check after the fold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum1_valid_r <= 1'b0;
      sum2_valid_r <= 1'b0;
    end else begin
      sum1_valid_r <= rsp_write;
      sum2_valid_r <= sum1_valid_r;
    end
  end

  logic [SUM_GROUPS-1:0][31:0] sum1_part;
  logic [          31:0]       sum2_total;

  always_comb begin
    sum1_part = '0;
    for (int v = 0; v < LINE_VALS; v++) begin
      sum1_part[v/4] = sum1_part[v/4] + rsp_data[v];
    end
    sum2_total = '0;
    for (int g = 0; g < SUM_GROUPS; g++) begin
      sum2_total = sum2_total + sum1_part_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_write) begin
      sum1_slot_r <= rsp_slot;
      sum1_row_r  <= rsp_row;
      sum1_part_r <= sum1_part;
    end
    if (sum1_valid_r) begin
      sum2_slot_r  <= sum1_slot_r;
      sum2_row_r   <= sum1_row_r;
      sum2_total_r <= sum2_total;
    end
  end

  // Read the head slot's rows one ahead of the writeback and the stream. The register keeps
  // the wide row mux out of the scratchpad write data and the beat to post.
  assign head_out = state_r[head_r] == SL_WRITE || state_r[head_r] == SL_STREAM;
  assign row_pop = (wb_take && wb_line_r == LINE_IDX_W'(ROW_LINES - 1)) ||
      (state_r[head_r] == SL_STREAM && o_out_valid && i_out_ready && st_row_last);
  assign row_load = head_out && rd_row_r < pass_r[head_r].rows && (!row_valid_r || row_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r <= '0;
      row_valid_r <= 1'b0;
    end else if (!head_out) begin
      rd_row_r <= '0;
      row_valid_r <= 1'b0;
    end else begin
      if (row_load) begin
        rd_row_r <= rd_row_r + 1'b1;
      end
      if (row_load) begin
        row_valid_r <= 1'b1;
      end else if (row_pop) begin
        row_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_r <= lane_buf[rd_row_r[ROW_W-1:0]][head_r];
    end
  end

  // Cut the head slot's rows into beats of POST_LANES values
  logic [COL_IDX_W:0] beat_col;
  logic [COL_IDX_W:0] cols_left;
  entry_t [BEATS*POST_LANES-1:0] row_padded;
  entry_t [POST_LANES-1:0] beat_entries;

  assign row_padded = (BEATS * POST_LANES * ENTRY_W)'(row_r);
  assign beat_entries = row_padded[int'(st_beat_r)*POST_LANES+:POST_LANES];

  // Walk the writeback of the head slot
  assign wb_last = wb_row_r + 1'b1 == pass_r[head_r].rows && wb_line_r == LINE_IDX_W'(ROW_LINES - 1);

  always_comb begin
    parity_hit = '0;
    if (wb_take) begin
      for (int v = 0; v < LINE_VALS; v++) begin
        if (entry_bad(row_r[int'(wb_line_r)*LINE_VALS+v])) begin
          parity_hit[head_r] = 1'b1;
        end
      end
    end
    if (o_out_valid && i_out_ready) begin
      for (int v = 0; v < POST_LANES; v++) begin
        if (v < int'(o_out.count) && entry_bad(beat_entries[v])) begin
          parity_hit[head_r] = 1'b1;
        end
      end
    end
  end

  // Stream the head slot to post, POST_LANES values of one row a beat

  assign beat_col = (COL_IDX_W + 1)'(int'(st_beat_r) * POST_LANES);
  assign cols_left = pass_r[head_r].cols - beat_col;
  assign st_row_last = cols_left <= (COL_IDX_W + 1)'(POST_LANES);
  assign st_last = st_row_last && st_row_r + 1'b1 == pass_r[head_r].rows;
  assign o_out_valid = out_presented_r ||
      (((state_r[head_r] == SL_STREAM && row_valid_r) || state_r[head_r] == SL_OPEN) &&
       !slot_aborted[head_r]);

  always_comb begin
    o_out = '0;
    o_out.ctx = pass_r[head_r].ctx;
    o_out.is_fp = is_fp(pass_r[head_r].fmt);
    o_out.m = pass_r[head_r].m0 + 16'(pass_r[head_r].tile_m) + 16'(st_row_r);
    o_out.n0 = pass_r[head_r].n0 + 16'(pass_r[head_r].tile_n) + 16'(beat_col);
    o_out.count = st_row_last ? (POST_W + 1)'(cols_left) : (POST_W + 1)'(POST_LANES);
    o_out.vec_half = pass_r[head_r].vec_half;
    o_out.row_last = st_row_last;
    o_out.tile_last = st_last;
    o_out.job_last = st_last && pass_r[head_r].job_last;
    for (int v = 0; v < POST_LANES; v++) begin
      o_out.data[v] = beat_entries[v][31:0];
    end

    // A bad pass of the last K step sends one empty beat in its place, so post opens the
    // row block in pass order and the retried tile lands in the same staging slot
    if (state_r[head_r] == SL_OPEN) begin
      o_out.count = '0;
      o_out.row_last = 1'b0;
      o_out.tile_last = 1'b0;
      o_out.job_last = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_presented_r <= 1'b0;
    end else begin
      out_presented_r <= o_out_valid && !i_out_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_row_r  <= '0;
      wb_line_r <= '0;
      st_row_r  <= '0;
      st_beat_r <= '0;
    end else begin
      if (state_r[head_r] != SL_WRITE) begin
        wb_row_r  <= '0;
        wb_line_r <= '0;
      end else if (wb_take) begin
        if (wb_line_r == LINE_IDX_W'(ROW_LINES - 1)) begin
          wb_line_r <= '0;
          wb_row_r  <= wb_row_r + 1'b1;
        end else begin
          wb_line_r <= wb_line_r + 1'b1;
        end
      end
      if (state_r[head_r] != SL_STREAM) begin
        st_row_r  <= '0;
        st_beat_r <= '0;
      end else if (o_out_valid && i_out_ready) begin
        if (st_row_last) begin
          st_beat_r <= '0;
          st_row_r  <= st_row_r + 1'b1;
        end else begin
          st_beat_r <= st_beat_r + 1'b1;
        end
      end
    end
  end

  // Step each slot through fold, settle, writeback or stream, and done
  assign done_fire = state_r[head_r] == SL_DONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: SL_FREE};
      settle_r <= '0;
      arr_bad_r <= '0;
      failed_r <= '0;
      aborted_r <= '0;
      skipped_r <= '0;
      bad_r <= '0;
      next_r <= '0;
      head_r <= '0;
    end else begin
      if (accept) begin
        next_r <= slot_after(next_r);
      end
      if (done_fire) begin
        head_r <= slot_after(head_r);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_aborted[s]) begin
          aborted_r[s] <= 1'b1;
        end
        // A pass of an aborted job that the feeder dropped sends no drains. A report that
        // names a live pass can only come from an upset and is ignored.
        if (i_skip_valid && state_r[s] == SL_RUN && slot_aborted[s] &&
            pass_r[s].id[PASS_SEQ_W-1:0] == i_skip_seq) begin
          skipped_r[s] <= 1'b1;
        end
        if (i_arr_err.valid && i_arr_err.pass_seq == pass_r[s].id[PASS_SEQ_W-1:0] &&
            (state_r[s] == SL_RUN || state_r[s] == SL_SETTLE)) begin
          arr_bad_r[s] <= 1'b1;
        end
        if (rsp_expect && rsp_slot == slot_idx_t'(s) && i_sp_rsp.poison) begin
          failed_r[s] <= 1'b1;
        end
        unique case (state_r[s])
          SL_FREE: begin
            if (lane_pre_begin[s]) begin
              failed_r[s] <= 1'b0;
            end
            if (lane_start[s]) begin
              state_r[s] <= SL_RUN;
              arr_bad_r[s] <= 1'b0;
              failed_r[s] <= pre_ready_r && failed_r[s];
              aborted_r[s] <= 1'b0;
              skipped_r[s] <= 1'b0;
              bad_r[s] <= 1'b0;
            end
          end
          SL_RUN: begin
            settle_r[s] <= SETTLE_W'(ERR_SETTLE);
            if ((all_done_r[s] || skipped_r[s]) &&
                !(pre_active_r && pre_slot_r == slot_idx_t'(s))) begin
              state_r[s] <= SL_SETTLE;
            end
          end
          SL_SETTLE: begin
            settle_r[s] <= settle_r[s] - 1'b1;
            if (settle_r[s] == '0) begin
              state_r[s] <= SL_WAIT;
              bad_r[s]   <= any_bad_r[s] || arr_bad_r[s];
            end
          end
          SL_WAIT: begin
            if (head_r == slot_idx_t'(s)) begin
              if (slot_aborted[s] || failed_r[s]) begin
                state_r[s] <= SL_DONE;
              end else if (bad_r[s]) begin
                state_r[s] <= (pass_r[s].last_k && !pass_r[s].retry) ? SL_OPEN : SL_DONE;
              end else if (pass_r[s].last_k) begin
                state_r[s] <= SL_STREAM;
              end else begin
                state_r[s] <= SL_WRITE;
              end
            end
          end
          SL_WRITE: begin
            if ((wb_take && wb_last) || (slot_aborted[s] && !sp_presented_r)) begin
              state_r[s] <= SL_DONE;
            end
          end
          SL_STREAM: begin
            if ((o_out_valid && i_out_ready && st_last) || (slot_aborted[s] && !out_presented_r)) begin
              state_r[s] <= SL_DONE;
            end
          end
          SL_OPEN: begin
            if ((o_out_valid && i_out_ready) || (slot_aborted[s] && !out_presented_r)) begin
              state_r[s] <= SL_DONE;
            end
          end
          SL_DONE: begin
            state_r[s] <= SL_FREE;
          end
          default: begin
            state_r[s] <= SL_FREE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (lane_start[s] || lane_pre_begin[s]) begin
        pass_r[s] <= i_pass;
      end
    end
  end

  assign o_pass_done_valid = done_fire;
  assign o_pass_done_id = pass_r[head_r].id;
  assign o_pass_done_bad = bad_r[head_r];
  // Pulse once for every pass found bad; two in one cycle take two pulses
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cksum_hit[s] = state_r[s] == SL_SETTLE && settle_r[s] == '0 &&
          (any_bad_r[s] || arr_bad_r[s]) && !slot_aborted[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cksum_pending_r <= '0;
    end else begin
      cksum_pending_r <= cksum_pending_r - PENDING_W'(cksum_pending_r != '0) +
          PENDING_W'($countones(cksum_hit));
    end
  end

  assign o_cnt_cksum = cksum_pending_r != '0;

  // Report poisoned preloads and tile-buffer parity at writeback, once a pass
  logic      [SLOTS-1:0] poison_hit;
  slot_idx_t             err_pick;

  always_comb begin
    err_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      poison_hit[s] = rsp_expect && rsp_slot == slot_idx_t'(s) && i_sp_rsp.poison;
      err_want[s]   = (poison_hit[s] || parity_hit[s]) && !err_sent_r[s] && !slot_aborted[s];
      if (err_want[s]) begin
        err_pick = slot_idx_t'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_sent_r <= '0;
      o_err_valid <= 1'b0;
      o_err <= '0;
    end else begin
      o_err_valid <= err_want != '0;
      if (err_want != '0) begin
        o_err.ctx <= pass_r[err_pick].ctx;
        o_err.code <= poison_hit[err_pick] ? ST_POISON : ST_CHECKSUM;
        o_err.detail <= poison_hit[err_pick] ? 8'd0 : CSUM_DETAIL_PARITY;
        o_err.addr <= '0;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (lane_start[s]) begin
          err_sent_r[s] <= 1'b0;
        end else if (err_want[s] && err_pick == slot_idx_t'(s)) begin
          err_sent_r[s] <= 1'b1;
        end
      end
    end
  end

  // Contexts with a pass in a slot
  always_comb begin
    o_ctx_idle = '1;
    for (int s = 0; s < SLOTS; s++) begin
      if (state_r[s] != SL_FREE) begin
        o_ctx_idle[pass_r[s].ctx] = 1'b0;
      end
    end
  end

  // Only poison and data of a response are used, and only lane 0 starts the column chain
  logic unused;
  assign unused = ^{i_sp_rsp_valid, i_sp_rsp.corrected, lane_col[ARRAY_ROWS-1:1]};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  assert property (o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out));

  // Read data arrives exactly SPAD_RD_LAT cycles after its request
  assert property (i_sp_rsp_valid == rsp_expect);

  // MX records never overrun the queue
  assert property (i_mx_valid |-> !mx_valid_r[mx_wr_r])
  else $error("abx_acc: MX record queue overflow");

  // A preloaded FP pass starts with every partial sum in its tile buffer
  assert property (accept && pre_ready_r |-> !pre_active_r && pre_slot_r == next_r);
  assert property (pre_ready_r |-> state_r[next_r] == SL_FREE);

  // Passes finish in order, one at a time
  logic other_done;
  logic all_free;
  always_comb begin
    other_done = 1'b0;
    all_free   = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_idx_t'(s) != head_r && state_r[s] == SL_DONE) begin
        other_done = 1'b1;
      end
      if (state_r[s] != SL_FREE) begin
        all_free = 1'b0;
      end
    end
  end
  assert property (done_fire |-> !other_done);

  // A dropped pass is one of an aborted job that waits for its drains
  logic skip_hit;
  always_comb begin
    skip_hit = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (state_r[s] == SL_RUN && pass_r[s].id[PASS_SEQ_W-1:0] == i_skip_seq &&
          slot_aborted[s]) begin
        skip_hit = 1'b1;
      end
    end
  end
  a_skip_aborted :
  assert property (i_skip_valid |-> skip_hit)
  else $error("abx_acc: drop report for pass %0d, not an aborted one", i_skip_seq);
  assert property (accept |-> state_r[next_r] == SL_FREE);
  assert property (state_r[head_r] == SL_FREE |-> all_free);

  // Writeback and stream take only a loaded row
  assert property (wb_take |-> row_valid_r);
  assert property (o_out_valid && state_r[head_r] == SL_STREAM |-> row_valid_r);
`endif

endmodule
