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

  localparam int unsigned OUT_W = $clog2(SPAD_RD_LAT + 2);
  localparam int unsigned SUM_GROUPS = (LINE_VALS + 3) / 4;

  // Preload read presented to the scratchpad, voted
  typedef struct packed {
    logic                  valid;
    logic [ROW_W-1:0]      row;
    logic [LINE_IDX_W-1:0] line;
  } pre_hold_t;

  // Preload control, voted
  typedef struct packed {
    logic      active;
    logic      early;
    logic      ready;
    slot_idx_t slot;
  } pre_t;

  // The pass a preload loads for, voted. A pass may be preloaded before it is accepted,
  // while its slot still writes back or streams the pass before it.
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
  slot_state_e [     SLOTS-1:0]                                   slot_state;
  slot_idx_t                                                      head;
  slot_idx_t                                                      next;
  logic        [     SLOTS-1:0]                                   slot_pre_bad;
  slot_pass_t  [     SLOTS-1:0]                                   pass;
  logic        [     SLOTS-1:0]                                   slot_aborted;
  logic                                                           accept;

  // Lanes
  lane_slot_t  [     SLOTS-1:0]                                   lane_slot;
  logic        [     SLOTS-1:0]                                   lane_start;
  logic        [     SLOTS-1:0]                                   lane_release;
  logic        [ARRAY_ROWS-1:0][       SLOTS-1:0]                 lane_done;
  logic        [ARRAY_ROWS-1:0][       SLOTS-1:0]                 lane_bad;
  entry_t      [ARRAY_ROWS-1:0][       SLOTS-1:0][ARRAY_COLS-1:0] lane_buf;
  logic        [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0][ COL_IDX_W-1:0] lane_col;
  logic        [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0][  MX_PTR_W-1:0] lane_mx_ptr;
  logic        [     SLOTS-1:0]                                   all_done;
  logic        [     SLOTS-1:0]                                   all_done_nxt;
  logic        [     SLOTS-1:0]                                   any_bad;
  logic        [     SLOTS-1:0]                                   any_bad_nxt;

  // Preload
  pre_t                                                           pre;
  pre_t                                                           pre_nxt;
  pre_pass_t                                                      pre_pass;
  pre_pass_t                                                      pre_pass_nxt;
  logic                                                           rsp_aborted;
  logic                                                           early_need;
  logic                                                           early_start;
  logic                                                           pre_begin;
  logic        [     SLOTS-1:0]                                   lane_pre_begin;
  logic        [ ROW_LINES-1:0][         ROW_W:0]                 pre_row_r;
  logic        [ ROW_LINES-1:0][         ROW_W:0]                 pre_row_shadow_r;
  logic        [     OUT_W-1:0]                                   pre_out_r;
  logic        [     OUT_W-1:0]                                   pre_out_held;
  logic        [     OUT_W-1:0]                                   pre_out_sent;
  logic                                                           pre_out_bad;
  logic                                                           pre_count_bad;
  logic                                                           pre_more;
  logic        [LINE_IDX_W-1:0]                                   pre_line;
  logic        [       ROW_W:0]                                   pre_row;
  logic                                                           pre_req;
  logic                                                           pre_load;
  logic                                                           pre_take;
  pre_hold_t                                                      pre_hold;
  pre_hold_t                                                      pre_hold_nxt;

  // Scratchpad responses
  logic                                                           rsp_expect;
  slot_idx_t                                                      rsp_slot;
  logic        [     ROW_W-1:0]                                   rsp_row;
  logic        [LINE_IDX_W-1:0]                                   rsp_line;
  logic                                                           rsp_write;
  logic        [ LINE_VALS-1:0][            31:0]                 rsp_data;

  // Preload row sums
  sum_ctl_t                                                       sum_ctl;
  sum_ctl_t                                                       sum_ctl_nxt;
  logic        [SUM_GROUPS-1:0][            31:0]                 sum1_part_r;
  logic        [          31:0]                                   sum2_total_r;

  // Writeback and stream of the head slot
  logic                                                           head_out;
  logic        [       ROW_W:0]                                   rd_row;
  logic                                                           write_end;
  logic                                                           write_waiting;
  logic                                                           out_take;
  logic                                                           stream_end;
  logic                                                           out_waiting;
  logic                                                           head_parity_hit;

  // MX records
  mx_blk_t     [  MX_DEPTH-1:0]                                   mx_r;
  logic        [  MX_DEPTH-1:0]                                   mx_valid_r;
  logic        [  MX_PTR_W-1:0]                                   mx_wr_r;
  logic        [  MX_PTR_W-1:0]                                   mx_free_r;
  col_scale_t  [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0]                 col_chain;
  col_scale_t  [ARRAY_ROWS-1:1][DRAIN_HALVES-1:0]                 col_chain_r;

  // FP blocks drain every 32 cycles from the start of a pass, faster than a refused preload
  // can follow, so an FP pass after the first K step is preloaded before it is accepted. An
  // integer pass drains once at its end, so it is accepted into a free slot at once and
  // preloads while it computes. When its slot still writes back or streams, it preloads
  // behind that walk instead, so the two overlap as they do in FP.
  assign early_need = i_pass_valid && !i_pass.first_k && !i_ctx_abort[i_pass.ctx] && (is_fp(
      i_pass.fmt
  ) || slot_state[next] != SL_FREE);
  assign early_start = early_need && !pre.active && !pre.ready &&
      (slot_state[next] == SL_FREE || (head == next &&
      (slot_state[next] == SL_WRITE || slot_state[next] == SL_STREAM)));

  // Accept a pass into the next slot when no preload is under way
  assign o_pass_ready = i_rst_n && slot_state[next] == SL_FREE && !pre.active &&
      (!early_need || pre.ready);
  assign accept = i_pass_valid && o_pass_ready && i_feed_ready;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      lane_pre_begin[s] = early_start && next == slot_idx_t'(s);
    end
  end

  // Step each slot through fold, settle, writeback or stream, and done
  abx_acc_slots u_slots (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_accept         (accept),
      .i_pass           (i_pass),
      .i_ctx_abort      (i_ctx_abort),
      .i_skip_valid     (i_skip_valid),
      .i_skip_seq       (i_skip_seq),
      .i_arr_err        (i_arr_err),
      .i_all_done       (all_done),
      .i_any_bad        (any_bad),
      .i_pre_active     (pre.active),
      .i_pre_ready      (pre.ready),
      .i_pre_slot       (pre.slot),
      .i_pre_begin      (lane_pre_begin),
      .i_pre_begin_any  (pre_begin),
      .i_pre_ctx        (pre_pass.ctx),
      .i_pre_count_bad  (pre_count_bad),
      .i_rsp_expect     (rsp_expect),
      .i_rsp_slot       (rsp_slot),
      .i_rsp_poison     (i_pre_rsp.poison),
      .i_rsp_aborted    (rsp_aborted),
      .i_write_end      (write_end),
      .i_write_waiting  (write_waiting),
      .i_out_take       (out_take),
      .i_stream_end     (stream_end),
      .i_out_waiting    (out_waiting),
      .i_parity_hit     (head_parity_hit),
      .o_state          (slot_state),
      .o_head           (head),
      .o_next           (next),
      .o_pre_bad        (slot_pre_bad),
      .o_aborted        (slot_aborted),
      .o_start          (lane_start),
      .o_pass           (pass),
      .o_lane_slot      (lane_slot),
      .o_pass_done_valid(o_pass_done_valid),
      .o_pass_done_id   (o_pass_done_id),
      .o_pass_done_bad  (o_pass_done_bad),
      .o_ctx_idle       (o_ctx_idle),
      .o_err_valid      (o_err_valid),
      .o_err            (o_err),
      .o_cnt_cksum      (o_cnt_cksum)
  );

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

  assign pre_row_free = !(head_out && head == pre.slot) || pre_row < rd_row ||
      pre_row >= pass[head].rows;
  assign pre_stop = !pre.early && slot_aborted[pre.slot];
  assign pre_req = pre.active && pre_more && pre_row_free && !pre_stop && !slot_pre_bad[pre.slot];

  // Write back on one port and preload on the other, so both run at once. The preload
  // read is loaded into a voted register that alone drives the port, so an upset line
  // counter can neither change a request that waits nor reach the port within a cycle. It
  // is only charged to its pass by the shadow compare.
  assign pre_load = pre_req && (!pre_hold.valid || i_pre_ready);
  assign o_pre_valid = pre_hold.valid;
  assign pre_take = pre_hold.valid && i_pre_ready;

  always_comb begin
    o_pre_req = '0;
    o_pre_req.addr = psum_line(pre_pass.tile, pre_hold.row, pre_hold.line);
  end

  always_comb begin
    pre_hold_nxt.valid = pre_load || (pre_hold.valid && !i_pre_ready);
    pre_hold_nxt.row   = pre_load ? pre_row[ROW_W-1:0] : pre_hold.row;
    pre_hold_nxt.line  = pre_load ? pre_line : pre_hold.line;
  end

  abx_vote #(
      .WIDTH($bits(pre_hold_t))
  ) u_pre_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (pre_hold_nxt),
      .o_q    (pre_hold)
  );


  // Walk the preload; an aborted preload stops and frees the lanes
  logic pre_issue_done;

  assign pre_issue_done = !pre_more || pre_stop || slot_pre_bad[pre.slot];

  assign pre_begin = early_start || (accept && !i_pass.first_k && !pre.ready);

  always_comb begin
    pre_nxt = pre;
    if (accept) begin
      pre_nxt.ready = 1'b0;
    end
    if (pre_begin) begin
      pre_nxt.active = 1'b1;
      pre_nxt.early  = early_start;
      pre_nxt.slot   = next;
    end else if (pre.active) begin
      if (pre_issue_done && !pre_hold.valid && pre_out_r == '0) begin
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
        if (pre_load) begin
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
    end else if (pre.active && pre_load) begin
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
      if (slot_pre_bad[s]) begin
        lane_release[s] = 1'b1;
      end
    end
  end

  // Match read data to its request. The stages are voted, since a lost or misrouted
  // request leaves a lane waiting for its line.
  localparam int unsigned TRACK_W = 1 + SLOT_W + ROW_W + LINE_IDX_W;

  logic [SPAD_RD_LAT:0][TRACK_W-1:0] track;

  assign track[0] = {pre_take, pre.slot, pre_hold.row, pre_hold.line};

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
  assign rsp_write = rsp_expect && !rsp_aborted && !slot_pre_bad[rsp_slot];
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

  // Write back or stream the head slot
  abx_acc_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_head         (head),
      .i_state        (slot_state[head]),
      .i_pass         (pass[head]),
      .i_aborted      (slot_aborted[head]),
      .i_buf          (lane_buf),
      .o_sp_valid     (o_sp_valid),
      .i_sp_ready     (i_sp_ready),
      .o_sp_req       (o_sp_req),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (i_out_ready),
      .o_out          (o_out),
      .o_head_out     (head_out),
      .o_rd_row       (rd_row),
      .o_write_end    (write_end),
      .o_write_waiting(write_waiting),
      .o_out_take     (out_take),
      .o_stream_end   (stream_end),
      .o_out_waiting  (out_waiting),
      .o_parity_hit   (head_parity_hit)
  );

  // Writes get no response, only poison and data of a preload response are used, and only
  // lane 0 starts the column chains
  logic unused;
  assign unused = ^{i_sp_rsp, i_pre_rsp.corrected, lane_col[ARRAY_ROWS-1:1]};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Read data arrives exactly SPAD_RD_LAT cycles after its request, and writes are not answered
  assert property (i_pre_rsp_valid == rsp_expect);
  assert property (!i_sp_rsp_valid);
  assert property (o_pre_valid && !i_pre_ready |=> o_pre_valid && $stable(o_pre_req));

  // A preload into a slot that still gives out its last pass stays behind that walk
  assert property (pre_load && head_out && head == pre.slot |->
                   pre_row < rd_row || pre_row >= pass[head].rows);

  // MX records never overrun the queue
  assert property (i_mx_valid |-> !mx_valid_r[mx_wr_r])
  else $error("abx_acc: MX record queue overflow");

  // A preloaded pass starts with every partial sum in its tile buffer
  assert property (accept && pre.ready |-> !pre.active && pre.slot == next);
  assert property (pre.ready |-> slot_state[next] == SL_FREE || slot_state[next] == SL_WRITE ||
                   slot_state[next] == SL_STREAM || slot_state[next] == SL_DONE);
`endif

endmodule
