// Accumulator lane

module abx_acc_lane
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  lane_slot_t [       SLOTS-1:0]                 i_slot,
    input  logic       [       SLOTS-1:0]                 i_start,
    input  logic                                          i_start_loaded,
    input  logic                                          i_start_keep,
    input  logic       [       SLOTS-1:0]                 i_pre_begin,
    input  logic       [       SLOTS-1:0]                 i_release_loads,
    input  logic                                          i_pre_valid,
    input  logic       [      SLOT_W-1:0]                 i_pre_slot,
    input  logic       [  LINE_IDX_W-1:0]                 i_pre_line,
    input  logic       [   LINE_VALS-1:0][          31:0] i_pre_data,
    input  logic                                          i_pre_sum_valid,
    input  logic       [      SLOT_W-1:0]                 i_pre_sum_slot,
    input  logic       [            31:0]                 i_pre_sum,
    input  drain_t     [DRAIN_HALVES-1:0]                 i_drain,
    input  chk_t                                          i_chk,
    input  col_scale_t [DRAIN_HALVES-1:0]                 i_col_scale,
    input  row_scale_t [    MX_DEPTH-1:0]                 i_row_scale,
    output logic       [DRAIN_HALVES-1:0][ COL_IDX_W-1:0] o_col,
    output logic       [DRAIN_HALVES-1:0][  MX_PTR_W-1:0] o_mx_ptr,
    output logic       [       SLOTS-1:0]                 o_done,
    output logic       [       SLOTS-1:0]                 o_bad,
    output entry_t     [       SLOTS-1:0][ARRAY_COLS-1:0] o_buf
);

  localparam int unsigned PEND_W = 3;
  localparam int unsigned CHK_WAIT = 15;
  localparam int unsigned HALF_IDX_W = (HALF_COLS > 1) ? $clog2(HALF_COLS) : 1;
  localparam logic [HALF_IDX_W-1:0] LAST_COL = HALF_IDX_W'(HALF_COLS - 1);

  // The second half ends a block HALF_COLS cycles after the first, and two cycles more are
  // allowed before the first half's sum goes on alone
  localparam int unsigned HALF_WAIT = HALF_COLS + 1;
  localparam int unsigned HALF_WAIT_W = $clog2(HALF_WAIT + 1);

  if (DRAIN_HALVES != 2) begin : g_check_halves
    $error("abx_acc_lane pairs exactly two drain halves");
  end

  // Per-slot progress
  logic   [       SLOTS-1:0][ ROW_LINES-1:0]                loaded;
  logic   [       SLOTS-1:0]                                bad_r;
  logic   [       SLOTS-1:0][    PEND_W-1:0]                sum_pend;
  logic   [       SLOTS-1:0][          31:0]                pre_sum_r;
  logic   [       SLOTS-1:0][          31:0]                chk_value_r;
  logic   [       SLOTS-1:0]                                verified_r;
  logic   [       SLOTS-1:0]                                bad_set;

  // Fold paths, one per half row
  logic   [DRAIN_HALVES-1:0]                                block_valid;
  logic   [DRAIN_HALVES-1:0][     CHK_W-1:0]                block_sum;
  logic   [DRAIN_HALVES-1:0][    SLOT_W-1:0]                block_owner;
  logic   [DRAIN_HALVES-1:0][PASS_SEQ_W-1:0]                block_seq;
  logic   [DRAIN_HALVES-1:0]                                block_last;
  logic   [DRAIN_HALVES-1:0][    SLOT_W-1:0]                block_cur;
  logic   [DRAIN_HALVES-1:0]                                half_sum_valid;
  logic   [DRAIN_HALVES-1:0][     CHK_W-1:0]                half_sum;
  logic   [DRAIN_HALVES-1:0][    SLOT_W-1:0]                half_owner;
  logic   [DRAIN_HALVES-1:0][PASS_SEQ_W-1:0]                half_seq;
  logic   [DRAIN_HALVES-1:0]                                half_last;
  logic   [DRAIN_HALVES-1:0][    SLOT_W-1:0]                half_cur;
  logic   [DRAIN_HALVES-1:0][     SLOTS-1:0]                half_arrived;
  logic   [DRAIN_HALVES-1:0][     SLOTS-1:0]                half_settled;
  logic   [DRAIN_HALVES-1:0][     SLOTS-1:0]                half_bad_set;
  entry_t [DRAIN_HALVES-1:0][     SLOTS-1:0][HALF_COLS-1:0] half_buf;

  for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_half
    abx_acc_half #(
        .COL_BASE(h * HALF_COLS)
    ) u_half (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_slot      (i_slot),
        .i_start     (i_start),
        .i_start_keep(i_start_keep),
        .i_loaded    (loaded),
        .i_pre_valid (i_pre_valid),
        .i_pre_slot  (i_pre_slot),
        .i_pre_line  (i_pre_line),
        .i_pre_data  (i_pre_data),
        .i_drain     (i_drain[h]),
        .i_col_scale (i_col_scale[h]),
        .i_row_scale (i_row_scale),
        .o_col       (o_col[h]),
        .o_mx_ptr    (o_mx_ptr[h]),
        .o_cur       (block_cur[h]),
        .o_sum_valid (block_valid[h]),
        .o_sum       (block_sum[h]),
        .o_sum_owner (block_owner[h]),
        .o_sum_seq   (block_seq[h]),
        .o_sum_last  (block_last[h]),
        .o_arrived   (half_arrived[h]),
        .o_settled   (half_settled[h]),
        .o_bad_set   (half_bad_set[h]),
        .o_buf       (half_buf[h])
    );
  end

  // Register both halves' block sums before the join. The half's block add and the join
  // add do not fit in one cycle together. The check value and the current slot of the
  // second half take the same extra cycle, so the pairing sees them in the same order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_sum_valid <= '0;
      half_cur <= '0;
    end else begin
      half_sum_valid <= block_valid;
      half_cur <= block_cur;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < DRAIN_HALVES; h++) begin
      if (block_valid[h]) begin
        half_sum[h]   <= block_sum[h];
        half_owner[h] <= block_owner[h];
        half_seq[h]   <= block_seq[h];
        half_last[h]  <= block_last[h];
      end
    end
  end

  // Register the check value, twice to match the block sums
  chk_t chk_in_r;
  chk_t chk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_in_r <= '0;
      chk_r <= '0;
    end else begin
      chk_in_r <= i_chk;
      chk_r <= chk_in_r;
    end
  end

  // Hold the first half's block sum until the second half ends the same block. A sum that
  // finds no partner still goes on to meet its check value, and its pass goes bad.
  logic                   first_valid_r;
  logic [      CHK_W-1:0] first_sum_r;
  logic [     SLOT_W-1:0] first_owner_r;
  logic [ PASS_SEQ_W-1:0] first_seq_r;
  logic                   first_last_r;
  logic [HALF_WAIT_W-1:0] first_wait_r;
  logic                   first_timeout;
  logic                   first_evict;
  logic                   halves_differ;
  logic                   join_valid;
  logic [      CHK_W-1:0] join_sum;
  logic [     SLOT_W-1:0] join_owner;
  logic [ PASS_SEQ_W-1:0] join_seq;
  logic                   join_last;

  assign first_timeout = first_valid_r && first_wait_r == HALF_WAIT_W'(HALF_WAIT);
  assign first_evict = first_valid_r && !half_sum_valid[1] && (half_sum_valid[0] || first_timeout);
  assign halves_differ = first_owner_r != half_owner[1] || first_seq_r != half_seq[1] ||
      first_last_r != half_last[1];

  assign join_valid = half_sum_valid[1] || first_evict;
  assign join_owner = half_sum_valid[1] ? half_owner[1] : first_owner_r;
  assign join_seq = half_sum_valid[1] ? half_seq[1] : first_seq_r;
  assign join_last = half_sum_valid[1] ? half_last[1] : first_last_r;

  always_comb begin
    join_sum = first_sum_r;
    if (half_sum_valid[1]) begin
      join_sum = half_sum[1] + (first_valid_r ? first_sum_r : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
      first_sum_r   <= '0;
      first_owner_r <= '0;
      first_seq_r   <= '0;
      first_last_r  <= 1'b0;
      first_wait_r  <= '0;
    end else begin
      if (half_sum_valid[0]) begin
        first_valid_r <= 1'b1;
        first_sum_r   <= half_sum[0];
        first_owner_r <= half_owner[0];
        first_seq_r   <= half_seq[0];
        first_last_r  <= half_last[0];
        first_wait_r  <= '0;
      end else begin
        if (half_sum_valid[1] || first_timeout) begin
          first_valid_r <= 1'b0;
        end
        if (first_valid_r && !first_timeout) begin
          first_wait_r <= first_wait_r + 1'b1;
        end
      end
    end
  end

  // Register the row sum of both halves, so the add stays apart from the compare
  logic                  sum_in_valid;
  logic [     CHK_W-1:0] sum_in_r;
  logic [    SLOT_W-1:0] sum_in_owner_r;
  logic [PASS_SEQ_W-1:0] sum_in_seq_r;
  logic                  sum_in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_in_valid <= 1'b0;
    end else begin
      sum_in_valid <= join_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (join_valid) begin
      sum_in_r       <= join_sum;
      sum_in_owner_r <= join_owner;
      sum_in_seq_r   <= join_seq;
      sum_in_last_r  <= join_last;
    end
  end

  // Pair each block's row sum with the check value of that block
  logic                          sum_hold_valid_r;
  logic [             CHK_W-1:0] sum_hold_r;
  logic [            SLOT_W-1:0] sum_hold_owner_r;
  logic                          sum_hold_last_r;
  logic [        PASS_SEQ_W-1:0] sum_hold_seq_r;
  logic [$clog2(CHK_WAIT+1)-1:0] sum_wait_r;
  logic                          chk_hold_valid_r;
  chk_t                          chk_hold_r;
  logic                          chk_in_valid;
  logic                          pair;
  logic [             CHK_W-1:0] pair_sum;
  logic [            SLOT_W-1:0] pair_owner;
  logic [        PASS_SEQ_W-1:0] pair_seq;
  logic                          pair_last;
  chk_t                          pair_chk;
  logic                          sum_mismatch;
  logic                          sum_orphan;
  logic [            SLOT_W-1:0] sum_bad_slot;
  logic                          chk_orphan;
  logic                          sum_timeout;

  assign chk_in_valid = chk_r.valid;
  assign pair = (sum_hold_valid_r || sum_in_valid) && (chk_hold_valid_r || chk_in_valid);
  assign pair_sum = sum_hold_valid_r ? sum_hold_r : sum_in_r;
  assign pair_owner = sum_hold_valid_r ? sum_hold_owner_r : sum_in_owner_r;
  assign pair_seq = sum_hold_valid_r ? sum_hold_seq_r : sum_in_seq_r;
  assign pair_last = sum_hold_valid_r ? sum_hold_last_r : sum_in_last_r;
  assign pair_chk = chk_hold_valid_r ? chk_hold_r : chk_r;
  assign sum_mismatch = pair && (pair_sum != pair_chk.data || pair_seq != pair_chk.pass_seq ||
                                 pair_last != pair_chk.pass_last);
  assign sum_timeout = sum_hold_valid_r && sum_wait_r == CHK_WAIT[$bits(sum_wait_r)-1:0];
  assign sum_orphan = (!pair && sum_hold_valid_r && sum_in_valid) || (sum_timeout && !pair);
  assign sum_bad_slot = sum_orphan ? sum_hold_owner_r : pair_owner;
  assign chk_orphan = !pair && chk_hold_valid_r && chk_in_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_hold_valid_r <= 1'b0;
      sum_hold_r <= '0;
      sum_hold_owner_r <= '0;
      sum_hold_last_r <= 1'b0;
      sum_hold_seq_r <= '0;
      sum_wait_r <= '0;
      chk_hold_valid_r <= 1'b0;
      chk_hold_r <= '0;
    end else begin
      // Keep what the pair did not use
      if (pair) begin
        sum_hold_valid_r <= sum_hold_valid_r && sum_in_valid;
        chk_hold_valid_r <= chk_hold_valid_r && chk_in_valid;
      end else begin
        sum_hold_valid_r <= (sum_hold_valid_r && !sum_timeout) || sum_in_valid;
        chk_hold_valid_r <= chk_hold_valid_r || chk_in_valid;
      end
      if (sum_in_valid) begin
        sum_hold_r <= sum_in_r;
        sum_hold_owner_r <= sum_in_owner_r;
        sum_hold_last_r <= sum_in_last_r;
        sum_hold_seq_r <= sum_in_seq_r;
      end
      if (chk_in_valid) begin
        chk_hold_r <= chk_r;
      end
      if (sum_in_valid || !sum_hold_valid_r) begin
        sum_wait_r <= '0;
      end else if (!sum_timeout) begin
        sum_wait_r <= sum_wait_r + 1'b1;
      end
    end
  end

  // Keep the integer check value for the check after the fold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_value_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_start[s]) begin
          chk_value_r[s] <= '0;
        end else if (pair && pair_owner == SLOT_W'(s)) begin
          chk_value_r[s] <= pair_chk.data[31:0];
        end
      end
    end
  end

  // Check the new partial sums of an integer pass against the check value
  typedef struct packed {
    logic                  busy;
    logic                  read;
    logic [SLOT_W-1:0]     slot;
    logic [HALF_IDX_W-1:0] col;
    logic                  entry_valid;
    logic                  entry_last;
    logic                  check;
  } verify_ctl_t;

  verify_ctl_t                          verify;
  verify_ctl_t                          verify_nxt;
  entry_t      [DRAIN_HALVES-1:0]       verify_entry_r;
  logic        [DRAIN_HALVES-1:0][31:0] verify_sum_r;
  logic        [       SLOTS-1:0]       fold_done;
  logic        [       SLOTS-1:0]       verify_want;
  logic                                 verify_start;
  logic        [      SLOT_W-1:0]       verify_pick;
  logic                                 verify_last;
  logic                                 verify_parity_bad;
  logic                                 verify_mismatch;

  always_comb begin
    verify_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      fold_done[s] = i_slot[s].active && half_arrived[0][s] && half_arrived[1][s] &&
          half_settled[0][s] && half_settled[1][s] &&
          !(half_sum_valid[0] && half_owner[0] == SLOT_W'(s)) &&
          !(half_sum_valid[1] && half_owner[1] == SLOT_W'(s)) &&
          !(first_valid_r && first_owner_r == SLOT_W'(s)) &&
          !(sum_in_valid && sum_in_owner_r == SLOT_W'(s)) &&
          !(sum_hold_valid_r && sum_hold_owner_r == SLOT_W'(s));
      verify_want[s] = fold_done[s] && !i_slot[s].is_fp && !i_slot[s].skipped &&
          !verified_r[s] && (&loaded[s]) && sum_pend[s] == '0;
      if (verify_want[s]) begin
        verify_pick = SLOT_W'(s);
      end
    end
  end

  // Read one entry of each half a cycle into registers and sum each half, then compare the
  // two sums a cycle later, so the buffer reads stay off the adders
  assign verify_start = !verify.busy && (verify_want != '0);
  assign verify_last = verify.entry_valid && verify.entry_last;
  assign verify_parity_bad = verify.entry_valid && (entry_bad(
      verify_entry_r[0]
  ) || entry_bad(
      verify_entry_r[1]
  ));
  assign verify_mismatch = verify.check &&
      verify_sum_r[0] + verify_sum_r[1] != pre_sum_r[verify.slot] + chk_value_r[verify.slot];

  // The walk is voted, since a lost last entry would leave the slot waiting for ever
  always_comb begin
    verify_nxt = verify;
    verify_nxt.entry_valid = verify.read;
    verify_nxt.entry_last = verify.col == LAST_COL;
    verify_nxt.check = verify_last;
    if (verify_start) begin
      verify_nxt.busy = 1'b1;
      verify_nxt.read = 1'b1;
      verify_nxt.slot = verify_pick;
      verify_nxt.col  = '0;
    end else begin
      if (verify.read) begin
        verify_nxt.col = verify.col + 1'b1;
        if (verify.col == LAST_COL) begin
          verify_nxt.read = 1'b0;
        end
      end
      if (verify.check) begin
        verify_nxt.busy = 1'b0;
      end
    end
  end

  abx_vote #(
      .WIDTH($bits(verify_ctl_t))
  ) u_verify (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (verify_nxt),
      .o_q    (verify)
  );

  for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_verify
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        verify_sum_r[h] <= '0;
      end else if (verify_start) begin
        verify_sum_r[h] <= '0;
      end else if (verify.entry_valid) begin
        verify_sum_r[h] <= verify_sum_r[h] + verify_entry_r[h][31:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (verify.read) begin
        verify_entry_r[h] <= half_buf[h][verify.slot][verify.col];
      end
    end
  end

  // Collect the reasons a pass goes bad
  always_comb begin
    bad_set = half_bad_set[0] | half_bad_set[1];
    if (half_sum_valid[1] && (!first_valid_r || halves_differ)) begin
      bad_set[half_owner[1]] = 1'b1;
    end
    if (half_sum_valid[1] && first_valid_r && halves_differ) begin
      bad_set[first_owner_r] = 1'b1;
    end
    if (first_evict) begin
      bad_set[first_owner_r] = 1'b1;
    end
    if (sum_mismatch || sum_orphan) begin
      bad_set[sum_bad_slot] = 1'b1;
    end
    if (chk_orphan && i_slot[half_cur[1]].active) begin
      bad_set[half_cur[1]] = 1'b1;
    end
    if (verify_parity_bad || verify_mismatch) begin
      bad_set[verify.slot] = 1'b1;
    end
  end

  // Update per-slot state; a start clears its slot. The preload counts and the loaded lines
  // are voted, because an upset there stops the slot for ever.
  typedef struct packed {
    logic [SLOTS-1:0][PEND_W-1:0]    sum_pend;
    logic [SLOTS-1:0][ROW_LINES-1:0] loaded;
  } slot_ctl_t;

  slot_ctl_t                            slot_ctl;
  slot_ctl_t                            slot_ctl_nxt;
  logic      [SLOTS-1:0][   PEND_W-1:0] sum_pend_nxt;
  logic      [SLOTS-1:0][ROW_LINES-1:0] loaded_nxt;
  logic      [SLOTS-1:0]                bad_nxt;
  logic      [SLOTS-1:0][         31:0] pre_sum_nxt;
  logic      [SLOTS-1:0]                verified_nxt;

  always_comb begin
    sum_pend_nxt = sum_pend;
    loaded_nxt = loaded;
    bad_nxt = bad_r;
    pre_sum_nxt = pre_sum_r;
    verified_nxt = verified_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_start[s] && i_start_keep) begin
        // Partial sums preloaded ahead of the start stay in place
        bad_nxt[s] = 1'b0;
        verified_nxt[s] = 1'b0;
        sum_pend_nxt[s] = sum_pend[s] - PEND_W'(i_pre_sum_valid && i_pre_sum_slot == SLOT_W'(s));
        if (i_pre_sum_valid && i_pre_sum_slot == SLOT_W'(s)) begin
          pre_sum_nxt[s] = pre_sum_r[s] + i_pre_sum;
        end
      end else if (i_start[s]) begin
        bad_nxt[s] = 1'b0;
        sum_pend_nxt[s] = '0;
        pre_sum_nxt[s] = '0;
        verified_nxt[s] = 1'b0;
        loaded_nxt[s] = i_start_loaded ? '1 : '0;
      end else if (i_pre_begin[s]) begin
        sum_pend_nxt[s] = '0;
        pre_sum_nxt[s]  = '0;
        loaded_nxt[s]   = '0;
      end else begin
        if (bad_set[s]) begin
          bad_nxt[s] = 1'b1;
        end
        sum_pend_nxt[s] = sum_pend[s] +
            PEND_W'(i_pre_valid && i_pre_slot == SLOT_W'(s)) -
            PEND_W'(i_pre_sum_valid && i_pre_sum_slot == SLOT_W'(s));
        if (i_pre_sum_valid && i_pre_sum_slot == SLOT_W'(s)) begin
          pre_sum_nxt[s] = pre_sum_r[s] + i_pre_sum;
        end
        if (verify.check && verify.slot == SLOT_W'(s)) begin
          verified_nxt[s] = 1'b1;
        end
        if (i_pre_valid && i_pre_slot == SLOT_W'(s)) begin
          loaded_nxt[s][i_pre_line] = 1'b1;
        end
        if (i_release_loads[s]) begin
          loaded_nxt[s] = '1;
        end
      end
    end
  end

  assign slot_ctl_nxt = '{sum_pend: sum_pend_nxt, loaded: loaded_nxt};
  assign sum_pend = slot_ctl.sum_pend;
  assign loaded = slot_ctl.loaded;

  abx_vote #(
      .WIDTH($bits(slot_ctl_t))
  ) u_slot_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (slot_ctl_nxt),
      .o_q    (slot_ctl)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
      pre_sum_r <= '0;
      verified_r <= '0;
    end else begin
      bad_r <= bad_nxt;
      pre_sum_r <= pre_sum_nxt;
      verified_r <= verified_nxt;
    end
  end

  // Put the two banks side by side in column order
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int h = 0; h < DRAIN_HALVES; h++) begin
        for (int c = 0; c < HALF_COLS; c++) begin
          o_buf[s][h*HALF_COLS+c] = half_buf[h][s][c];
        end
      end
    end
  end

  // The check value's valid bit is consumed by the pairing, and the first half's current
  // slot is not needed
  logic unused;
  assign unused = ^{pair_chk.valid, half_cur[0]};
  assign o_bad  = bad_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_done[s] = fold_done[s] && (i_slot[s].is_fp || verified_r[s]);
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The verify walk reads every entry before its compare
  assert property (verify.check |-> !verify.read && verify.busy);

  // A first-half sum leaves its register exactly once, joined or evicted
  assert property (first_valid_r && !half_sum_valid[0] && !half_sum_valid[1] && !first_timeout
                   |=> first_valid_r);
`endif

endmodule
