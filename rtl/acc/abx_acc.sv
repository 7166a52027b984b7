// Accumulator

module abx_acc
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_pass_valid,
    output logic                                        o_pass_ready,
    input  pass_t                                       i_pass,
    input  logic                                        i_feed_ready,
    input  logic                                        i_skip_valid,
    input  logic     [PASS_SEQ_W-1:0]                   i_skip_seq,
    input  drain_t   [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0] i_drain,
    input  chk_t     [ARRAY_ROWS-1:0]                   i_chk,
    input  arr_err_t                                    i_arr_err,
    input  logic                                        i_mx_valid,
    input  mx_blk_t                                     i_mx,
    output logic                                        o_sp_valid,
    input  logic                                        i_sp_ready,
    output sp_req_t                                     o_sp_req,
    input  logic                                        i_sp_rsp_valid,
    input  sp_rsp_t                                     i_sp_rsp,
    output logic                                        o_pre_valid,
    input  logic                                        i_pre_ready,
    output sp_req_t                                     o_pre_req,
    input  logic                                        i_pre_rsp_valid,
    input  sp_rsp_t                                     i_pre_rsp,
    output logic                                        o_pass_done_valid,
    output logic     [ PASS_ID_W-1:0]                   o_pass_done_id,
    output logic                                        o_pass_done_bad,
    output logic                                        o_out_valid,
    input  logic                                        i_out_ready,
    output acc_out_t                                    o_out,
    input  logic     [   NUM_CTX-1:0]                   i_ctx_abort,
    output logic     [   NUM_CTX-1:0]                   o_ctx_idle,
    output logic                                        o_err_valid,
    output job_err_t                                    o_err,
    output logic                                        o_cnt_cksum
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

  // Slot control, voted
  typedef struct packed {
    slot_state_e [SLOTS-1:0]        state;
    logic [SLOTS-1:0][SETTLE_W-1:0] settle;
    logic [SLOTS-1:0]               arr_bad;
    logic [SLOTS-1:0]               failed;
    logic [SLOTS-1:0]               aborted;
    logic [SLOTS-1:0]               skipped;
    logic [SLOTS-1:0]               bad;
    logic [SLOTS-1:0]               pre_bad;
    slot_idx_t                      next;
    slot_idx_t                      head;
  } ctl_t;

  // Writeback, stream and scratchpad request walk of the head slot, voted
  typedef struct packed {
    logic [ROW_W:0]        wb_row;
    logic [LINE_IDX_W-1:0] wb_line;
    logic [ROW_W:0]        st_row;
    logic [BEAT_W-1:0]     st_beat;
    logic [ROW_W:0]        rd_row;
    logic                  row_valid;
    logic                  out_presented;
    logic                  wb_presented;
    logic                  pre_presented;
    logic [ROW_W-1:0]      pre_held_row;
    logic [LINE_IDX_W-1:0] pre_held_line;
  } walk_t;

  // Preload control, voted
  typedef struct packed {
    logic      active;
    logic      early;
    logic      ready;
    slot_idx_t slot;
  } pre_t;

  // The pass a preload loads for, voted. An FP pass is preloaded before it is accepted,
  // while its slot may still write back or stream the pass before it.
  typedef struct packed {
    ctx_t              ctx;
    logic [TILE_W-1:0] tile;
    logic [ROW_W:0]    rows;
  } pre_pass_t;

  // Preload row sum control, voted
  typedef struct packed {
    logic             sum1_valid;
    slot_idx_t        sum1_slot;
    logic [ROW_W-1:0] sum1_row;
    logic             sum2_valid;
    slot_idx_t        sum2_slot;
    logic [ROW_W-1:0] sum2_row;
  } sum_ctl_t;

  // Slots, one per tile buffer
  ctl_t                                                          ctl;
  ctl_t                                                          ctl_nxt;
  slot_pass_t [     SLOTS-1:0]                                   pass;
  slot_pass_t [     SLOTS-1:0]                                   pass_nxt;
  logic       [     SLOTS-1:0]                                   err_sent_r;
  logic       [     SLOTS-1:0]                                   slot_aborted;
  logic                                                          accept;

  // Lanes
  lane_slot_t [     SLOTS-1:0]                                   lane_slot;
  logic       [     SLOTS-1:0]                                   lane_start;
  logic       [     SLOTS-1:0]                                   lane_release;
  logic       [ARRAY_ROWS-1:0][       SLOTS-1:0]                 lane_done;
  logic       [ARRAY_ROWS-1:0][       SLOTS-1:0]                 lane_bad;
  entry_t     [ARRAY_ROWS-1:0][       SLOTS-1:0][ARRAY_COLS-1:0] lane_buf;
  logic       [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0][ COL_IDX_W-1:0] lane_col;
  logic       [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0][  MX_PTR_W-1:0] lane_mx_ptr;
  logic       [     SLOTS-1:0]                                   all_done;
  logic       [     SLOTS-1:0]                                   all_done_nxt;
  logic       [     SLOTS-1:0]                                   any_bad;
  logic       [     SLOTS-1:0]                                   any_bad_nxt;

  // Preload
  pre_t                                                          pre;
  pre_t                                                          pre_nxt;
  pre_pass_t                                                     pre_pass;
  pre_pass_t                                                     pre_pass_nxt;
  logic                                                          rsp_aborted;
  logic                                                          early_need;
  logic                                                          early_start;
  logic       [     SLOTS-1:0]                                   lane_pre_begin;
  logic       [ ROW_LINES-1:0][         ROW_W:0]                 pre_row_r;
  logic       [ ROW_LINES-1:0][         ROW_W:0]                 pre_row_shadow_r;
  logic       [     OUT_W-1:0]                                   pre_out_r;
  logic       [     OUT_W-1:0]                                   pre_out_held;
  logic       [     OUT_W-1:0]                                   pre_out_sent;
  logic                                                          pre_out_bad;
  logic                                                          pre_count_bad;
  logic                                                          pre_more;
  logic       [LINE_IDX_W-1:0]                                   pre_line;
  logic       [       ROW_W:0]                                   pre_row;
  logic                                                          pre_req;
  logic                                                          pre_take;
  logic       [     ROW_W-1:0]                                   pre_req_row;
  logic       [LINE_IDX_W-1:0]                                   pre_req_line;

  // Scratchpad responses
  logic                                                          rsp_expect;
  slot_idx_t                                                     rsp_slot;
  logic       [     ROW_W-1:0]                                   rsp_row;
  logic       [LINE_IDX_W-1:0]                                   rsp_line;
  logic                                                          rsp_write;
  logic       [ LINE_VALS-1:0][            31:0]                 rsp_data;

  // Preload row sums
  sum_ctl_t                                                      sum_ctl;
  sum_ctl_t                                                      sum_ctl_nxt;
  logic       [SUM_GROUPS-1:0][            31:0]                 sum1_part_r;
  logic       [          31:0]                                   sum2_total_r;

  // Writeback and stream of the head slot
  walk_t                                                         walk;
  walk_t                                                         walk_nxt;
  logic                                                          wb_req;
  logic                                                          wb_take;
  logic                                                          wb_last;
  logic                                                          st_last;
  logic                                                          st_row_last;
  logic                                                          head_out;
  entry_t     [ARRAY_COLS-1:0]                                   row_r;
  logic                                                          row_load;
  logic                                                          row_pop;

  // MX records
  mx_blk_t    [  MX_DEPTH-1:0]                                   mx_r;
  logic       [  MX_DEPTH-1:0]                                   mx_valid_r;
  logic       [  MX_PTR_W-1:0]                                   mx_wr_r;
  logic       [  MX_PTR_W-1:0]                                   mx_free_r;
  col_scale_t [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0]                 col_chain;
  col_scale_t [ARRAY_ROWS-1:1][DRAIN_HALVES-1:0]                 col_chain_r;

  // Pass done and errors
  logic                                                          done_fire;
  logic       [     SLOTS-1:0]                                   err_want;
  logic       [     SLOTS-1:0]                                   parity_hit;
  logic       [ PENDING_W-1:0]                                   cksum_pending_r;
  logic       [     SLOTS-1:0]                                   cksum_hit;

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
  assign early_start = early_need && !pre.active && !pre.ready &&
      (ctl.state[ctl.next] == SL_FREE || (ctl.head == ctl.next &&
      (ctl.state[ctl.next] == SL_WRITE || ctl.state[ctl.next] == SL_STREAM)));

  // Accept a pass into the next slot when no preload is under way
  assign o_pass_ready = i_rst_n && ctl.state[ctl.next] == SL_FREE && !pre.active &&
      (!early_need || pre.ready);
  assign accept = i_pass_valid && o_pass_ready && i_feed_ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_aborted[s] = ctl.state[s] != SL_FREE && (ctl.aborted[s] || i_ctx_abort[pass[s].ctx]);
      lane_start[s] = accept && ctl.next == slot_idx_t'(s);
      lane_pre_begin[s] = early_start && ctl.next == slot_idx_t'(s);
      lane_slot[s].active = ctl.state[s] != SL_FREE;
      lane_slot[s].skipped = ctl.skipped[s];
      lane_slot[s].seq = pass[s].id[PASS_SEQ_W-1:0];
      lane_slot[s].is_fp = is_fp(pass[s].fmt);
      lane_slot[s].mxfp4 = pass[s].fmt == FMT_MXFP4;
      lane_slot[s].blocks = pass_blocks(pass[s].fmt, pass[s].k_len);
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
    assign start_keep = pre.ready && (ROW_W + 1)'(r) < i_pass.rows;
    assign pre_valid = rsp_write && rsp_row == ROW_W'(r);
    assign pre_sum_valid = sum_ctl.sum2_valid && sum_ctl.sum2_row == ROW_W'(r);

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
        .i_pre_sum_slot (sum_ctl.sum2_slot),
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

  // Gather lane status, voted because an early done would write back an unfinished fold
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      all_done_nxt[s] = !lane_start[s];
      any_bad_nxt[s]  = 1'b0;
      for (int r = 0; r < ARRAY_ROWS; r++) begin
        if (!lane_done[r][s]) begin
          all_done_nxt[s] = 1'b0;
        end
        if (lane_bad[r][s]) begin
          any_bad_nxt[s] = 1'b1;
        end
      end
    end
  end

  abx_vote #(
      .WIDTH(2 * SLOTS)
  ) u_lane_status (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({all_done_nxt, any_bad_nxt}),
      .o_q    ({all_done, any_bad})
  );

  // Queue MX records until the last lane has drained their block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mx_valid_r <= '0;
      mx_wr_r <= '0;
      mx_free_r <= '0;
    end else begin
      if (lane_mx_ptr[ARRAY_ROWS-1][DRAIN_HALVES-1] != mx_free_r) begin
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

  // Send column scales of each half down the lanes one row a cycle, in step with the drain
  // skew. The last lane's second half is the last to use a record.
  for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_chain_head
    assign col_chain[0][h].valid = mx_valid_r[lane_mx_ptr[0][h]];
    assign col_chain[0][h].col   = lane_col[0][h];
    assign col_chain[0][h].scale = mx_r[lane_mx_ptr[0][h]].scale_b[lane_col[0][h]];
    assign col_chain[0][h].nan   = mx_r[lane_mx_ptr[0][h]].nan_b[lane_col[0][h]];
  end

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
      if (pre_row_r[h] < pre_pass.rows &&
          (!pre_more || int'(pre_row_r[h]) + h * LINE_VALS <= int'(pre_row) + int'(pre_line) * LINE_VALS)) begin
        pre_more = 1'b1;
        pre_line = LINE_IDX_W'(h);
        pre_row  = pre_row_r[h];
      end
    end
  end

  // A preload into a slot that still writes back or streams its last pass follows that
  // walk row by row: a row is read only after the walk has taken it into its register.
  // An early preload runs before its pass is accepted, so the abort of the slot's last
  // pass does not stop it.
  logic pre_row_free;
  logic pre_stop;

  assign pre_row_free = !(head_out && ctl.head == pre.slot) || pre_row < walk.rd_row ||
      pre_row >= pass[ctl.head].rows;
  assign pre_stop = !pre.early && slot_aborted[pre.slot];
  assign pre_req = pre.active && pre_more && pre_row_free && !pre_stop && !ctl.pre_bad[pre.slot];
  assign wb_req = ctl.state[ctl.head] == SL_WRITE && walk.row_valid && !slot_aborted[ctl.head];

  // Write back on one port and preload on the other, so both run at once. A presented
  // preload read keeps its row and line in the voted walk, so an upset line counter cannot
  // change a request that waits.
  assign pre_req_row = walk.pre_presented ? walk.pre_held_row : pre_row[ROW_W-1:0];
  assign pre_req_line = walk.pre_presented ? walk.pre_held_line : pre_line;
  assign o_sp_valid = walk.wb_presented || wb_req;
  assign o_pre_valid = walk.pre_presented || pre_req;
  assign wb_take = o_sp_valid && i_sp_ready;
  assign pre_take = o_pre_valid && i_pre_ready;

  always_comb begin
    o_sp_req = '0;
    o_sp_req.we = 1'b1;
    o_sp_req.cw_en = '1;
    o_sp_req.addr = psum_line(pass[ctl.head].tile, walk.wb_row[ROW_W-1:0], walk.wb_line);
    for (int v = 0; v < LINE_VALS; v++) begin
      o_sp_req.wdata[32*v+:32] = row_r[int'(walk.wb_line)*LINE_VALS+v][31:0];
    end
  end

  always_comb begin
    o_pre_req = '0;
    o_pre_req.addr = psum_line(pre_pass.tile, pre_req_row, pre_req_line);
  end


  // Walk the preload; an aborted preload stops and frees the lanes
  logic pre_issue_done;

  assign pre_issue_done = !pre_more || pre_stop || ctl.pre_bad[pre.slot];

  logic pre_begin;

  assign pre_begin = early_start || (accept && !i_pass.first_k && !pre.ready);

  always_comb begin
    pre_nxt = pre;
    if (accept) begin
      pre_nxt.ready = 1'b0;
    end
    if (pre_begin) begin
      pre_nxt.active = 1'b1;
      pre_nxt.early  = early_start;
      pre_nxt.slot   = ctl.next;
    end else if (pre.active) begin
      if (pre_issue_done && !walk.pre_presented && pre_out_r == '0 && !pre_take) begin
        pre_nxt.active = 1'b0;
        pre_nxt.ready  = pre.early;
      end
    end
  end

  abx_vote #(
      .WIDTH($bits(pre_t))
  ) u_pre (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (pre_nxt),
      .o_q    (pre)
  );

  assign pre_pass_nxt = pre_begin ?
      '{ctx: i_pass.ctx, tile: i_pass.tile, rows: i_pass.rows}
      : pre_pass;

  abx_vote #(
      .WIDTH($bits(pre_pass_t))
  ) u_pre_pass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (pre_pass_nxt),
      .o_q    (pre_pass)
  );

  // Count requests per line and reads outstanding. An outstanding count that differs from
  // the voted response tracker is set back to the tracker's count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_row_r <= '0;
      pre_out_r <= '0;
    end else begin
      if (pre_out_bad) begin
        pre_out_r <= pre_out_sent;
      end else begin
        pre_out_r <= pre_out_r + OUT_W'(pre_take) - OUT_W'(rsp_expect);
      end
      if (pre_begin) begin
        pre_row_r <= '0;
      end else if (pre.active) begin
        if (pre_take) begin
          pre_row_r[pre_line] <= pre_row_r[pre_line] + 1'b1;
        end
      end
    end
  end

  // Keep a shadow of the line counters to compare against
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_row_shadow_r <= '0;
    end else if (pre_begin) begin
      pre_row_shadow_r <= '0;
    end else if (pre.active && pre_take) begin
      pre_row_shadow_r[pre_line] <= pre_row_shadow_r[pre_line] + (ROW_W + 1)'(1);
    end
  end

  // Abandon the walk of a preload whose counters disagree, and charge its pass. Its lanes are
  // released and its remaining read data is dropped, so the pass ends bad and is retried.
  assign pre_count_bad = pre.active && (pre_row_r != pre_row_shadow_r || pre_out_bad);

  always_comb begin
    lane_release = '0;
    if (pre.active && pre_stop) begin
      lane_release[pre.slot] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (ctl.pre_bad[s]) begin
        lane_release[s] = 1'b1;
      end
    end
  end

  // Match read data to its request. The stages are voted, since a lost or misrouted
  // request leaves a lane waiting for its line.
  localparam int unsigned TRACK_W = 1 + SLOT_W + ROW_W + LINE_IDX_W;

  logic [SPAD_RD_LAT:0][TRACK_W-1:0] track;

  assign track[0] = {pre_take, pre.slot, pre_req_row, pre_req_line};

  for (genvar i = 1; i <= SPAD_RD_LAT; i++) begin : g_rsp_track
    abx_vote #(
        .WIDTH(TRACK_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (track[i-1][TRACK_W-1] ? track[i-1] : {1'b0, track[i][TRACK_W-2:0]}),
        .o_q    (track[i])
    );
  end

  assign {rsp_expect, rsp_slot, rsp_row, rsp_line} = track[SPAD_RD_LAT];

  // Count the reads the tracker holds now and after this cycle
  always_comb begin
    pre_out_held = '0;
    pre_out_sent = '0;
    for (int i = 1; i <= SPAD_RD_LAT; i++) begin
      pre_out_held = pre_out_held + OUT_W'(track[i][TRACK_W-1]);
      pre_out_sent = pre_out_sent + OUT_W'(track[i-1][TRACK_W-1]);
    end
  end

  assign pre_out_bad = pre_out_r != pre_out_held;

  assign rsp_aborted = !pre.early && slot_aborted[rsp_slot];
  assign rsp_write = rsp_expect && !rsp_aborted && !ctl.pre_bad[rsp_slot];
  assign rsp_data = i_pre_rsp.rdata;

  // Sum each preloaded line for the check after the fold
  always_comb begin
    sum_ctl_nxt = sum_ctl;
    sum_ctl_nxt.sum1_valid = rsp_write;
    sum_ctl_nxt.sum2_valid = sum_ctl.sum1_valid;
    if (rsp_write) begin
      sum_ctl_nxt.sum1_slot = rsp_slot;
      sum_ctl_nxt.sum1_row  = rsp_row;
    end
    if (sum_ctl.sum1_valid) begin
      sum_ctl_nxt.sum2_slot = sum_ctl.sum1_slot;
      sum_ctl_nxt.sum2_row  = sum_ctl.sum1_row;
    end
  end

  abx_vote #(
      .WIDTH($bits(sum_ctl_t))
  ) u_sum_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (sum_ctl_nxt),
      .o_q    (sum_ctl)
  );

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
      sum1_part_r <= sum1_part;
    end
    if (sum_ctl.sum1_valid) begin
      sum2_total_r <= sum2_total;
    end
  end

  // Read the head slot's rows one ahead of the writeback and the stream. The register keeps
  // the wide row mux out of the scratchpad write data and the beat to post.
  assign head_out = ctl.state[ctl.head] == SL_WRITE || ctl.state[ctl.head] == SL_STREAM;
  assign row_pop = (wb_take && walk.wb_line == LINE_IDX_W'(ROW_LINES - 1)) ||
      (ctl.state[ctl.head] == SL_STREAM && o_out_valid && i_out_ready && st_row_last);
  assign row_load = head_out && walk.rd_row < pass[ctl.head].rows && (!walk.row_valid || row_pop);


  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_r <= lane_buf[walk.rd_row[ROW_W-1:0]][ctl.head];
    end
  end

  // Cut the head slot's rows into beats of POST_LANES values
  logic [COL_IDX_W:0] beat_col;
  logic [COL_IDX_W:0] cols_left;
  entry_t [BEATS*POST_LANES-1:0] row_padded;
  entry_t [POST_LANES-1:0] beat_entries;

  assign row_padded = (BEATS * POST_LANES * ENTRY_W)'(row_r);
  assign beat_entries = row_padded[int'(walk.st_beat)*POST_LANES+:POST_LANES];

  // Walk the writeback of the head slot
  assign wb_last = walk.wb_row + 1'b1 == pass[ctl.head].rows && walk.wb_line == LINE_IDX_W'(ROW_LINES - 1);

  always_comb begin
    parity_hit = '0;
    if (wb_take) begin
      for (int v = 0; v < LINE_VALS; v++) begin
        if (entry_bad(row_r[int'(walk.wb_line)*LINE_VALS+v])) begin
          parity_hit[ctl.head] = 1'b1;
        end
      end
    end
    if (o_out_valid && i_out_ready) begin
      for (int v = 0; v < POST_LANES; v++) begin
        if (v < int'(o_out.count) && entry_bad(beat_entries[v])) begin
          parity_hit[ctl.head] = 1'b1;
        end
      end
    end
  end

  // Stream the head slot to post, POST_LANES values of one row a beat

  assign beat_col = (COL_IDX_W + 1)'(int'(walk.st_beat) * POST_LANES);
  assign cols_left = pass[ctl.head].cols - beat_col;
  assign st_row_last = cols_left <= (COL_IDX_W + 1)'(POST_LANES);
  assign st_last = st_row_last && walk.st_row + 1'b1 == pass[ctl.head].rows;
  assign o_out_valid = walk.out_presented ||
      (((ctl.state[ctl.head] == SL_STREAM && walk.row_valid) || ctl.state[ctl.head] == SL_OPEN) &&
       !slot_aborted[ctl.head]);

  always_comb begin
    o_out = '0;
    o_out.ctx = pass[ctl.head].ctx;
    o_out.is_fp = is_fp(pass[ctl.head].fmt);
    o_out.m = pass[ctl.head].m0 + 16'(pass[ctl.head].tile_m) + 16'(walk.st_row);
    o_out.n0 = pass[ctl.head].n0 + 16'(pass[ctl.head].tile_n) + 16'(beat_col);
    o_out.count = st_row_last ? (POST_W + 1)'(cols_left) : (POST_W + 1)'(POST_LANES);
    o_out.vec_half = pass[ctl.head].vec_half;
    o_out.row_last = st_row_last;
    o_out.tile_last = st_last;
    o_out.job_last = st_last && pass[ctl.head].job_last;
    for (int v = 0; v < POST_LANES; v++) begin
      o_out.data[v] = beat_entries[v][31:0];
    end

    // A bad pass of the last K step sends one empty beat in its place, so post opens the
    // row block in pass order and the retried tile lands in the same staging slot
    if (ctl.state[ctl.head] == SL_OPEN) begin
      o_out.count = '0;
      o_out.row_last = 1'b0;
      o_out.tile_last = 1'b0;
      o_out.job_last = 1'b0;
    end
  end

  // Step the writeback, stream and request walk of the head slot
  always_comb begin
    walk_nxt = walk;
    walk_nxt.out_presented = o_out_valid && !i_out_ready;
    walk_nxt.wb_presented = o_sp_valid && !i_sp_ready;
    walk_nxt.pre_presented = o_pre_valid && !i_pre_ready;
    if (!walk.pre_presented) begin
      walk_nxt.pre_held_row  = pre_row[ROW_W-1:0];
      walk_nxt.pre_held_line = pre_line;
    end

    if (!head_out) begin
      walk_nxt.rd_row = '0;
      walk_nxt.row_valid = 1'b0;
    end else begin
      if (row_load) begin
        walk_nxt.rd_row = walk.rd_row + 1'b1;
        walk_nxt.row_valid = 1'b1;
      end else if (row_pop) begin
        walk_nxt.row_valid = 1'b0;
      end
    end

    if (ctl.state[ctl.head] != SL_WRITE) begin
      walk_nxt.wb_row  = '0;
      walk_nxt.wb_line = '0;
    end else if (wb_take) begin
      if (walk.wb_line == LINE_IDX_W'(ROW_LINES - 1)) begin
        walk_nxt.wb_line = '0;
        walk_nxt.wb_row  = walk.wb_row + 1'b1;
      end else begin
        walk_nxt.wb_line = walk.wb_line + 1'b1;
      end
    end

    if (ctl.state[ctl.head] != SL_STREAM) begin
      walk_nxt.st_row  = '0;
      walk_nxt.st_beat = '0;
    end else if (o_out_valid && i_out_ready) begin
      if (st_row_last) begin
        walk_nxt.st_beat = '0;
        walk_nxt.st_row  = walk.st_row + 1'b1;
      end else begin
        walk_nxt.st_beat = walk.st_beat + 1'b1;
      end
    end
  end

  abx_vote #(
      .WIDTH($bits(walk_t))
  ) u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (walk_nxt),
      .o_q    (walk)
  );

  // Step each slot through fold, settle, writeback or stream, and done
  assign done_fire = ctl.state[ctl.head] == SL_DONE;

  always_comb begin
    ctl_nxt = ctl;
    if (accept) begin
      ctl_nxt.next = slot_after(ctl.next);
    end
    if (done_fire) begin
      ctl_nxt.head = slot_after(ctl.head);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_aborted[s]) begin
        ctl_nxt.aborted[s] = 1'b1;
      end
      // A pass of an aborted job that the feeder dropped sends no drains. A report that
      // names a live pass can only come from an upset and is ignored.
      if (i_skip_valid && ctl.state[s] == SL_RUN && slot_aborted[s] &&
          pass[s].id[PASS_SEQ_W-1:0] == i_skip_seq) begin
        ctl_nxt.skipped[s] = 1'b1;
      end
      if (i_arr_err.valid && i_arr_err.pass_seq == pass[s].id[PASS_SEQ_W-1:0] &&
          (ctl.state[s] == SL_RUN || ctl.state[s] == SL_SETTLE)) begin
        ctl_nxt.arr_bad[s] = 1'b1;
      end
      if (rsp_expect && rsp_slot == slot_idx_t'(s) && i_pre_rsp.poison) begin
        ctl_nxt.failed[s] = 1'b1;
      end
      if (pre_count_bad && pre.slot == slot_idx_t'(s)) begin
        ctl_nxt.pre_bad[s] = 1'b1;
      end
      // An early preload may begin while the slot still writes back its last pass, which
      // no longer looks at these flags
      if (lane_pre_begin[s]) begin
        ctl_nxt.failed[s]  = 1'b0;
        ctl_nxt.pre_bad[s] = 1'b0;
      end
      unique case (ctl.state[s])
        SL_FREE: begin
          if (lane_start[s]) begin
            ctl_nxt.state[s] = SL_RUN;
            ctl_nxt.arr_bad[s] = 1'b0;
            ctl_nxt.failed[s] = pre.ready && ctl.failed[s];
            ctl_nxt.pre_bad[s] = pre.ready && ctl.pre_bad[s];
            ctl_nxt.aborted[s] = 1'b0;
            ctl_nxt.skipped[s] = 1'b0;
            ctl_nxt.bad[s] = 1'b0;
          end
        end
        SL_RUN: begin
          ctl_nxt.settle[s] = SETTLE_W'(ERR_SETTLE);
          if ((all_done[s] || ctl.skipped[s]) && !(pre.active && pre.slot == slot_idx_t'(s))) begin
            ctl_nxt.state[s] = SL_SETTLE;
          end
        end
        SL_SETTLE: begin
          ctl_nxt.settle[s] = ctl.settle[s] - 1'b1;
          if (ctl.settle[s] == '0) begin
            ctl_nxt.state[s] = SL_WAIT;
            ctl_nxt.bad[s]   = any_bad[s] || ctl.arr_bad[s] || ctl.pre_bad[s];
          end
        end
        SL_WAIT: begin
          if (ctl.head == slot_idx_t'(s)) begin
            if (slot_aborted[s] || ctl.failed[s]) begin
              ctl_nxt.state[s] = SL_DONE;
            end else if (ctl.bad[s]) begin
              ctl_nxt.state[s] = (pass[s].last_k && !pass[s].retry) ? SL_OPEN : SL_DONE;
            end else if (pass[s].last_k) begin
              ctl_nxt.state[s] = SL_STREAM;
            end else begin
              ctl_nxt.state[s] = SL_WRITE;
            end
          end
        end
        SL_WRITE: begin
          if ((wb_take && wb_last) || (slot_aborted[s] && !walk.wb_presented)) begin
            ctl_nxt.state[s] = SL_DONE;
          end
        end
        SL_STREAM: begin
          if ((o_out_valid && i_out_ready && st_last) || (slot_aborted[s] && !walk.out_presented)) begin
            ctl_nxt.state[s] = SL_DONE;
          end
        end
        SL_OPEN: begin
          if ((o_out_valid && i_out_ready) || (slot_aborted[s] && !walk.out_presented)) begin
            ctl_nxt.state[s] = SL_DONE;
          end
        end
        SL_DONE: begin
          ctl_nxt.state[s] = SL_FREE;
        end
        default: begin
          ctl_nxt.state[s] = SL_FREE;
        end
      endcase
    end
  end

  abx_vote #(
      .WIDTH($bits(ctl_t))
  ) u_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ctl_nxt),
      .o_q    (ctl)
  );

  // Keep each slot's pass, voted
  slot_pass_t pass_in;

  always_comb begin
    pass_in.id = i_pass.id;
    pass_in.ctx = i_pass.ctx;
    pass_in.fmt = i_pass.fmt;
    pass_in.tile_m = i_pass.tile_m;
    pass_in.tile_n = i_pass.tile_n;
    pass_in.k_len = i_pass.k_len;
    pass_in.rows = i_pass.rows;
    pass_in.cols = i_pass.cols;
    pass_in.tile = i_pass.tile;
    pass_in.last_k = i_pass.last_k;
    pass_in.retry = i_pass.retry;
    pass_in.m0 = i_pass.m0;
    pass_in.n0 = i_pass.n0;
    pass_in.vec_half = i_pass.vec_half;
    pass_in.job_last = i_pass.job_last;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_pass
    assign pass_nxt[s] = lane_start[s] ? pass_in : pass[s];

    abx_vote #(
        .WIDTH($bits(slot_pass_t))
    ) u_pass (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (pass_nxt[s]),
        .o_q    (pass[s])
    );
  end

  assign o_pass_done_valid = done_fire;
  assign o_pass_done_id = pass[ctl.head].id;
  assign o_pass_done_bad = ctl.bad[ctl.head];
  // Pulse once for every pass found bad; two in one cycle take two pulses
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cksum_hit[s] = ctl.state[s] == SL_SETTLE && ctl.settle[s] == '0 &&
          (any_bad[s] || ctl.arr_bad[s] || ctl.pre_bad[s]) && !slot_aborted[s];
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

  // Report a poisoned preload once a preload, against the pass it loads for, and tile-buffer
  // parity at writeback once a pass
  logic      poison_want;
  logic      pre_err_sent_r;
  slot_idx_t err_pick;
  logic      err_valid_r;
  job_err_t  err_r;

  assign poison_want = rsp_expect && i_pre_rsp.poison && !rsp_aborted && !pre_err_sent_r;

  always_comb begin
    err_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      err_want[s] = parity_hit[s] && !err_sent_r[s] && !slot_aborted[s];
      if (err_want[s]) begin
        err_pick = slot_idx_t'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_sent_r <= '0;
      pre_err_sent_r <= 1'b0;
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      err_valid_r <= poison_want || err_want != '0;
      if (poison_want) begin
        err_r.ctx <= pre_pass.ctx;
        err_r.code <= ST_POISON;
        err_r.detail <= 8'd0;
        err_r.addr <= '0;
      end else if (err_want != '0) begin
        err_r.ctx <= pass[err_pick].ctx;
        err_r.code <= ST_CHECKSUM;
        err_r.detail <= CSUM_DETAIL_PARITY;
        err_r.addr <= '0;
      end
      if (pre_begin) begin
        pre_err_sent_r <= 1'b0;
      end else if (poison_want) begin
        pre_err_sent_r <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (lane_start[s]) begin
          err_sent_r[s] <= 1'b0;
        end else if (err_want[s] && !poison_want && err_pick == slot_idx_t'(s)) begin
          err_sent_r[s] <= 1'b1;
        end
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Contexts with a pass in a slot
  always_comb begin
    o_ctx_idle = '1;
    for (int s = 0; s < SLOTS; s++) begin
      if (ctl.state[s] != SL_FREE) begin
        o_ctx_idle[pass[s].ctx] = 1'b0;
      end
    end
  end

  // Writes get no response, only poison and data of a preload response are used, only lane 0
  // starts the column chains, and the operand fields of a pass are the feeder's
  logic unused;
  assign unused = ^{
    i_sp_rsp,
    i_pre_rsp.corrected,
    lane_col[ARRAY_ROWS-1:1],
    i_pass.trans_a,
    i_pass.trans_b,
    i_pass.a_base,
    i_pass.b_base,
    i_pass.mx_a_base,
    i_pass.mx_b_base,
    i_pass.rb_last
  };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  assert property (o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out));

  // Read data arrives exactly SPAD_RD_LAT cycles after its request, and writes are not answered
  assert property (i_pre_rsp_valid == rsp_expect);
  assert property (!i_sp_rsp_valid);
  assert property (o_pre_valid && !i_pre_ready |=> o_pre_valid && $stable(o_pre_req));

  // A preload into a slot that still gives out its last pass stays behind that walk
  assert property (pre_take && head_out && ctl.head == pre.slot && !walk.pre_presented |->
                   (ROW_W + 1)'(pre_req_row) < walk.rd_row ||
                   (ROW_W + 1)'(pre_req_row) >= pass[ctl.head].rows);

  // MX records never overrun the queue
  assert property (i_mx_valid |-> !mx_valid_r[mx_wr_r])
  else $error("abx_acc: MX record queue overflow");

  // A preloaded FP pass starts with every partial sum in its tile buffer
  assert property (accept && pre.ready |-> !pre.active && pre.slot == ctl.next);
  assert property (pre.ready |-> ctl.state[ctl.next] == SL_FREE || ctl.state[ctl.next] == SL_WRITE ||
                   ctl.state[ctl.next] == SL_STREAM || ctl.state[ctl.next] == SL_DONE);

  // Passes finish in order, one at a time
  logic other_done;
  logic all_free;
  always_comb begin
    other_done = 1'b0;
    all_free   = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_idx_t'(s) != ctl.head && ctl.state[s] == SL_DONE) begin
        other_done = 1'b1;
      end
      if (ctl.state[s] != SL_FREE) begin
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
      if (ctl.state[s] == SL_RUN && pass[s].id[PASS_SEQ_W-1:0] == i_skip_seq &&
          slot_aborted[s]) begin
        skip_hit = 1'b1;
      end
    end
  end
  a_skip_aborted :
  assert property (i_skip_valid |-> skip_hit)
  else $error("abx_acc: drop report for pass %0d, not an aborted one", i_skip_seq);
  assert property (accept |-> ctl.state[ctl.next] == SL_FREE);
  assert property (ctl.state[ctl.head] == SL_FREE |-> all_free);

  // Writeback and stream take only a loaded row
  assert property (wb_take |-> walk.row_valid);
  assert property (o_out_valid && ctl.state[ctl.head] == SL_STREAM |-> walk.row_valid);
`endif

endmodule
