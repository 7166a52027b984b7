// Accumulator fold path of one half row

module abx_acc_half
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
  import abx_acc_fp_pkg::*;
#(
    parameter int unsigned COL_BASE = 0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  lane_slot_t [     SLOTS-1:0]                i_slot,
    input  logic       [     SLOTS-1:0]                i_start,
    input  logic                                       i_start_keep,
    input  logic       [     SLOTS-1:0][ROW_LINES-1:0] i_loaded,
    input  logic                                       i_pre_valid,
    input  logic       [    SLOT_W-1:0]                i_pre_slot,
    input  logic       [LINE_IDX_W-1:0]                i_pre_line,
    input  logic       [ LINE_VALS-1:0][         31:0] i_pre_data,
    input  drain_t                                     i_drain,
    input  col_scale_t                                 i_col_scale,
    input  row_scale_t [  MX_DEPTH-1:0]                i_row_scale,
    output logic       [ COL_IDX_W-1:0]                o_col,
    output logic       [  MX_PTR_W-1:0]                o_mx_ptr,
    output logic       [    SLOT_W-1:0]                o_cur,
    output logic                                       o_sum_valid,
    output logic       [     CHK_W-1:0]                o_sum,
    output logic       [    SLOT_W-1:0]                o_sum_owner,
    output logic       [PASS_SEQ_W-1:0]                o_sum_seq,
    output logic                                       o_sum_last,
    output logic       [     SLOTS-1:0]                o_arrived,
    output logic       [     SLOTS-1:0]                o_settled,
    output logic       [     SLOTS-1:0]                o_bad_set,
    output entry_t     [     SLOTS-1:0][HALF_COLS-1:0] o_buf
);

  localparam int unsigned FOLD_LAT = FP_ENABLE ? FP_ADD_LAT : 1;
  localparam int unsigned CVT_STAGES = FP_ENABLE ? FP_CVT_LAT : 0;
  localparam int unsigned HALF_IDX_W = (HALF_COLS > 1) ? $clog2(HALF_COLS) : 1;
  localparam int unsigned STASH_W = HALF_IDX_W + 32 + 1;
  localparam int unsigned FLIGHT_W = $clog2(HALF_STASH_DEPTH + CVT_STAGES + FOLD_LAT + 4);
  localparam int unsigned LINE_SHIFT = $clog2(LINE_VALS);
  localparam logic [HALF_IDX_W-1:0] LAST_COL = HALF_IDX_W'(HALF_COLS - 1);

  // Pop to write of one entry: the buffer read, the fold stage and the adder
  localparam int unsigned FOLD_LOOP = FOLD_LAT + 2;

  if (FOLD_LOOP >= MIN_REVISIT) begin : g_check_loop
    $error("abx_acc_half: the fold loop must close before an entry comes back");
  end
  if (HALF_COLS > MIN_REVISIT) begin : g_check_half
    $error("abx_acc_half: a half row must drain within the revisit distance");
  end
  if (HALF_COLS < 2) begin : g_check_pair
    $error("abx_acc_half: a half row needs two columns, so that a block's second drain checks its first");
  end

  // Tile buffer line holding a column of this half
  function automatic logic [LINE_IDX_W-1:0] line_of(logic [HALF_IDX_W-1:0] col);
    return LINE_IDX_W'((COL_BASE + int'(col)) >> LINE_SHIFT);
  endfunction

  // Tile buffer bank
  entry_t [     SLOTS-1:0][HALF_COLS-1:0] buf_r;

  // Per-slot progress
  logic   [     SLOTS-1:0]                arrived;
  logic   [     SLOTS-1:0][  BLOCK_W-1:0] blocks_r;
  logic   [     SLOTS-1:0][ FLIGHT_W-1:0] flight;
  logic   [     SLOTS-1:0]                bad_set;
  logic   [     SLOTS-1:0]                arrived_set;
  logic   [     SLOTS-1:0]                flight_inc;
  logic   [     SLOTS-1:0]                flight_dec;

  // Arrival side
  drain_t                                 drain_r;
  logic   [    SLOT_W-1:0]                cur_r;
  logic   [HALF_IDX_W-1:0]                col_r;
  logic   [    SLOT_W-1:0]                block_owner;
  logic                                   block_owned;
  logic   [PASS_SEQ_W-1:0]                block_seq_r;
  logic                                   block_last_r;
  logic   [     CHK_W-1:0]                row_sum_r;
  logic   [  MX_PTR_W-1:0]                mx_ptr_r;

  // Register the drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
    end else begin
      drain_r <= i_drain;
    end
  end

  assign o_col = COL_IDX_W'(COL_BASE) + COL_IDX_W'(col_r);
  assign o_mx_ptr = mx_ptr_r;
  assign o_cur = cur_r;

  // Find the slot that owns a block at the first column of the half
  logic                  block_start;
  logic                  block_end;
  logic                  gap;
  logic                  fill;
  logic                  abandon;
  logic                  filled_r;
  logic [    SLOT_W-1:0] owner;
  logic                  owned;
  logic                  switch_pass;
  logic [     SLOTS-1:0] passed_over;
  logic                  owner_fp;
  logic [PASS_SEQ_W-1:0] value_seq;
  logic [   BLOCK_W-1:0] blocks_next;
  logic                  pass_end;
  logic                  skip_pass;
  logic                  claim;
  logic [     CHK_W-1:0] row_sum_next;

  // The first drain missing inside a block, which a cell with broken tags leaves out,
  // stands in for its column, so the block still ends one column a cycle after it began.
  // A second gap abandons the block, because a lone stray drain is no block at all.
  assign block_start = drain_r.valid && col_r == '0;
  assign gap = !drain_r.valid && col_r != '0;
  assign fill = gap && !filled_r;
  assign abandon = gap && filled_r;
  assign block_end = (drain_r.valid || fill) && col_r == LAST_COL;
  assign value_seq = drain_r.pass_seq;

  // Slots are started in pass order, so a block that belongs to a later slot than the
  // current one means the passes in between lost their drains. Skip ahead only when the
  // block's second drain, one cycle behind on the input, carries the same pass number,
  // because an upset of the first drain's number alone would give the block to a queued
  // pass and leave the current one waiting.
  logic next_agrees;

  assign next_agrees = i_drain.valid && i_drain.pass_seq == value_seq &&
      i_drain.pass_last == drain_r.pass_last;

  always_comb begin
    logic [SLOT_W-1:0] candidate;
    logic [ SLOTS-1:0] earlier;
    owner = block_owner;
    owned = block_owned;
    switch_pass = 1'b0;
    passed_over = '0;
    candidate = cur_r;
    earlier = '0;
    if (block_start) begin
      owner = cur_r;
      owned = 1'b0;
      for (int d = 0; d < SLOTS; d++) begin
        if (!owned && i_slot[candidate].active && !arrived[candidate] &&
            i_slot[candidate].seq == value_seq && (d == 0 || next_agrees)) begin
          owner = candidate;
          owned = 1'b1;
          switch_pass = d != 0;
          passed_over = earlier;
        end
        earlier[candidate] = 1'b1;
        candidate = slot_after(candidate);
      end
    end
  end

  assign owner_fp = FP_ENABLE && i_slot[owner].is_fp;
  assign blocks_next = blocks_r[owner] + 1'b1;
  assign pass_end = block_end && owned &&
      (blocks_next == i_slot[owner].blocks || (block_start ? drain_r.pass_last : block_last_r));
  assign row_sum_next = (block_start ? '0 : row_sum_r) + (drain_r.valid ? CHK_W'($signed(
      drain_r.data
  )) : '0);

  // An integer block that no slot owns ends the current pass as a bad one, since its tags
  // were upset on the way and no other block of that pass will come
  assign claim = block_end && !owned && i_slot[owner].active && !i_slot[owner].is_fp &&
      !i_slot[owner].skipped && !arrived[owner];

  // Step past a pass the feeder dropped, since no drain of it will come
  assign skip_pass = !block_start && i_slot[cur_r].active && i_slot[cur_r].skipped &&
      !arrived[cur_r];

  // Walk columns and blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      col_r <= '0;
      block_seq_r <= '0;
      block_last_r <= 1'b0;
      row_sum_r <= '0;
      mx_ptr_r <= '0;
      filled_r <= 1'b0;
    end else begin
      if (block_start) begin
        block_seq_r  <= drain_r.pass_seq;
        block_last_r <= drain_r.pass_last;
        if (switch_pass) begin
          cur_r <= owner;
        end
      end
      if (drain_r.valid || fill) begin
        row_sum_r <= row_sum_next;
        col_r <= block_end ? '0 : col_r + 1'b1;
      end else if (abandon) begin
        col_r <= '0;
      end
      if (block_end || abandon) begin
        filled_r <= 1'b0;
      end else if (fill) begin
        filled_r <= 1'b1;
      end
      if ((block_end || abandon) && owner_fp) begin
        mx_ptr_r <= mx_ptr_r + 1'b1;
      end
      if (skip_pass) begin
        cur_r <= slot_after(cur_r);
      end
      if (pass_end || claim) begin
        cur_r <= slot_after(owner);
      end
    end
  end

  // Keep the owner of the block under way, voted, since values of a block given to the wrong
  // slot leave the right one waiting
  abx_vote #(
      .WIDTH(SLOT_W + 1)
  ) u_owner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({owner, owned}),
      .o_q    ({block_owner, block_owned})
  );

  // Flag broken blocks, stray blocks and tags that change inside a block
  logic tag_mismatch;

  assign tag_mismatch = drain_r.valid && !block_start &&
      (drain_r.pass_seq != block_seq_r || drain_r.pass_last != block_last_r);

  // Hand the half's block sum to the lane
  assign o_sum_valid = block_end && (owned || claim);
  assign o_sum = row_sum_next;
  assign o_sum_owner = owner;
  assign o_sum_seq = block_start ? drain_r.pass_seq : block_seq_r;
  assign o_sum_last = block_start ? drain_r.pass_last : block_last_r;

  // Scale the FP block sum by its E8M0 scales
  row_scale_t row_scale;
  logic       mx_mismatch;

  assign row_scale = i_row_scale[mx_ptr_r];
  assign mx_mismatch = drain_r.valid && owned && owner_fp &&
      (!row_scale.valid || !i_col_scale.valid || i_col_scale.col != o_col ||
       row_scale.seq != drain_r.pass_seq || row_scale.pass_last != drain_r.pass_last);

  // Convert, then queue the values that wait for their partial sum
  logic                                  cvt_in;
  logic                                  cvt_valid;
  logic [                    SLOT_W-1:0] cvt_slot;
  logic [                HALF_IDX_W-1:0] cvt_col;
  logic [                          31:0] cvt_value;
  logic                                  stash_ready;
  logic                                  stash_overflow;
  logic                                  stash_valid;
  logic                                  stash_pop;
  logic [$clog2(HALF_STASH_DEPTH+1)-1:0] stash_count;
  logic [                   STASH_W-1:0] stash_head;
  logic [                    SLOT_W-1:0] head_slot;
  logic [                HALF_IDX_W-1:0] head_col;
  logic [                          31:0] head_value;
  logic                                  head_parity;

  assign cvt_in = drain_r.valid && owned;

  if (FP_ENABLE) begin : g_cvt
    localparam int unsigned CTL_W = 1 + SLOT_W + HALF_IDX_W;
    logic    [     31:0] tag_out;
    logic    [CTL_W-1:0] ctl_out;
    fp32_t               fp_value;
    fp_exp_t             exponent;
    logic                value_nan;

    assign exponent = fp_exp_t'(row_scale.scale) + fp_exp_t'(i_col_scale.scale) -
        fp_exp_t'(254) - fp_exp_t'(i_slot[owner].mxfp4 ? MXFP4_UNIT : E4M3_UNIT);
    assign value_nan = row_scale.nan || i_col_scale.nan || row_scale.scale == 8'hff ||
        i_col_scale.scale == 8'hff;

    abx_acc_cvt #(
        .IN_W (CELL_ACC_W),
        .TAG_W(32),
        .CTL_W(CTL_W)
    ) u_cvt (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (cvt_in),
        .i_value   (drain_r.data),
        .i_exponent(exponent),
        .i_nan     (value_nan),
        .i_tag     (drain_r.data[31:0]),
        .i_ctl     ({owner_fp, owner, col_r}),
        .o_valid   (cvt_valid),
        .o_value   (fp_value),
        .o_tag     (tag_out),
        .o_ctl     (ctl_out)
    );

    assign cvt_slot  = ctl_out[HALF_IDX_W+:SLOT_W];
    assign cvt_col   = ctl_out[HALF_IDX_W-1:0];
    assign cvt_value = ctl_out[CTL_W-1] ? fp_value : tag_out;
  end else begin : g_int
    // Integer-only builds carry no MX scales
    logic unused_scales;
    assign unused_scales = ^{row_scale.scale, row_scale.nan, i_col_scale.scale, i_col_scale.nan};

    assign cvt_valid = cvt_in;
    assign cvt_slot = owner;
    assign cvt_col = col_r;
    assign cvt_value = drain_r.data[31:0];
  end

  assign stash_overflow = cvt_valid && !stash_ready;

  // Give each entry even parity over its column and value. The check waits for the fold
  // stage, so the parity tree stays off the pop decision.
  abx_acc_stash #(
      .DEPTH (HALF_STASH_DEPTH),
      .SLOT_W(SLOT_W),
      .WIDTH (STASH_W)
  ) u_stash (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cvt_valid),
      .o_ready(stash_ready),
      .i_slot (cvt_slot),
      .i_data ({cvt_col, cvt_value, ^{cvt_col, cvt_value}}),
      .o_valid(stash_valid),
      .i_ready(stash_pop),
      .o_slot (head_slot),
      .o_data (stash_head),
      .o_count(stash_count)
  );

  assign head_col    = stash_head[33+:HALF_IDX_W];
  assign head_value  = stash_head[32:1];
  assign head_parity = stash_head[0];

  // Fold a value once its line is loaded and no fold of that entry is in flight. At the
  // full rate an entry comes back only after its fold has written it, so the interlock
  // holds a value only while the stash drains a backlog. The folds in flight are read from
  // the voted fold stages below, because a lost one would let a second fold of the entry
  // read the sum before the first has written it.
  localparam int unsigned FOLD_TAG_W = SLOT_W + HALF_IDX_W;

  logic                                  hazard;
  logic [LINE_IDX_W-1:0]                 head_line;
  logic [    FOLD_LAT:0]                 stage_valid;
  logic [    FOLD_LAT:0]                 stage_fp;
  logic [    FOLD_LAT:0][FOLD_TAG_W-1:0] stage_tag;

  assign head_line = line_of(head_col);

  always_comb begin
    hazard = 1'b0;
    for (int i = 0; i <= FOLD_LAT; i++) begin
      if (stage_valid[i] && stage_tag[i] == {head_slot, head_col}) begin
        hazard = 1'b1;
      end
    end
  end

  assign stash_pop = stash_valid && i_loaded[head_slot][head_line] && !hazard;

  // Read the partial sum. The fold's valid flag, slot and column are voted, because a
  // value added to the wrong column leaves the row sum that the check compares unchanged.
  typedef struct packed {
    logic                  valid;
    logic                  fp;
    logic [SLOT_W-1:0]     slot;
    logic [HALF_IDX_W-1:0] col;
  } fold_ctl_t;

  fold_ctl_t        fold;
  fold_ctl_t        fold_nxt;
  entry_t           fold_old_r;
  logic      [31:0] fold_value_r;
  logic             fold_value_parity_r;
  logic             fold_parity_bad;
  logic             fold_stash_bad;

  always_comb begin
    fold_nxt = fold;
    fold_nxt.valid = stash_pop;
    if (stash_pop) begin
      fold_nxt.fp   = FP_ENABLE && i_slot[head_slot].is_fp;
      fold_nxt.slot = head_slot;
      fold_nxt.col  = head_col;
    end
  end

  abx_vote #(
      .WIDTH($bits(fold_ctl_t))
  ) u_fold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fold_nxt),
      .o_q    (fold)
  );

  always_ff @(posedge i_clk) begin
    if (stash_pop) begin
      fold_old_r          <= buf_r[head_slot][head_col];
      fold_value_r        <= head_value;
      fold_value_parity_r <= head_parity;
    end
  end

  // Check the partial sum read from the tile buffer, and the stash entry with its column.
  // A bad stash entry still folds, into whatever column it names, and its pass goes bad.
  assign fold_parity_bad = fold.valid && entry_bad(fold_old_r);
  assign fold_stash_bad  = fold.valid && ^{fold.col, fold_value_r, fold_value_parity_r};

  // Add: INT32 with wrap-around, or FP32 to nearest even
  logic                         int_valid;
  logic  [FOLD_TAG_W-1:0]       int_tag;
  logic  [          31:0]       int_sum;
  logic                         fp_valid;
  logic  [FOLD_TAG_W-1:0]       fp_tag;
  fp32_t                        fp_sum;
  logic                         write_valid;
  logic  [    SLOT_W-1:0]       write_slot;
  logic  [HALF_IDX_W-1:0]       write_col;
  logic  [          31:0]       write_value;

  // Track every fold to the adder's latency, and delay the integer sum with it; valid
  // flags and tags are voted
  logic  [    FOLD_LAT:0][31:0] int_stage_sum;

  assign stage_valid[0]   = fold.valid;
  assign stage_fp[0]      = fold.fp;
  assign stage_tag[0]     = {fold.slot, fold.col};
  assign int_stage_sum[0] = fold_old_r[31:0] + fold_value_r;

  for (genvar i = 1; i <= FOLD_LAT; i++) begin : g_fold_stage
    logic [31:0] sum_r;

    abx_vote #(
        .WIDTH(2 + FOLD_TAG_W)
    ) u_track (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_d({
          stage_valid[i-1],
          stage_valid[i-1] ? {stage_fp[i-1], stage_tag[i-1]} : {stage_fp[i], stage_tag[i]}
        }),
        .o_q({stage_valid[i], stage_fp[i], stage_tag[i]})
    );

    always_ff @(posedge i_clk) begin
      if (stage_valid[i-1] && !stage_fp[i-1]) begin
        sum_r <= int_stage_sum[i-1];
      end
    end

    assign int_stage_sum[i] = sum_r;
  end

  assign int_valid = stage_valid[FOLD_LAT] && !stage_fp[FOLD_LAT];
  assign int_tag   = stage_tag[FOLD_LAT];
  assign int_sum   = int_stage_sum[FOLD_LAT];

  if (FP_ENABLE) begin : g_fp_add
    abx_acc_fp_add #(
        .TAG_W(FOLD_TAG_W)
    ) u_fp_add (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(fold.valid && fold.fp),
        .i_a    (fold_old_r[31:0]),
        .i_b    (fold_value_r),
        .i_tag  ({fold.slot, fold.col}),
        .o_valid(fp_valid),
        .o_sum  (fp_sum),
        .o_tag  (fp_tag)
    );
  end else begin : g_no_fp
    assign fp_valid = 1'b0;
    assign fp_tag   = '0;
    assign fp_sum   = '0;
  end

  assign write_valid = int_valid || fp_valid;
  assign write_slot  = fp_valid ? fp_tag[HALF_IDX_W+:SLOT_W] : int_tag[HALF_IDX_W+:SLOT_W];
  assign write_col   = fp_valid ? fp_tag[HALF_IDX_W-1:0] : int_tag[HALF_IDX_W-1:0];
  assign write_value = fp_valid ? fp_sum : int_sum;

  // Count values from the drain until they are written back or dropped
  always_comb begin
    flight_inc = '0;
    flight_dec = '0;
    if (cvt_in) begin
      flight_inc[owner] = 1'b1;
    end
    if (stash_overflow) begin
      flight_dec[cvt_slot] = 1'b1;
    end
    if (write_valid) begin
      flight_dec[write_slot] = 1'b1;
    end
  end

  // Collect the reasons a pass goes bad in this half
  always_comb begin
    bad_set = '0;
    arrived_set = '0;
    if (block_start && !owned && i_slot[cur_r].active) begin
      bad_set[cur_r] = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (switch_pass && passed_over[s] && !arrived[s]) begin
        if (!i_slot[s].skipped) begin
          bad_set[s] = 1'b1;
        end
        arrived_set[s] = 1'b1;
      end
    end
    if (skip_pass) begin
      arrived_set[cur_r] = 1'b1;
    end
    if ((gap || tag_mismatch) && i_slot[owner].active) begin
      bad_set[owner] = 1'b1;
    end
    if (pass_end) begin
      arrived_set[owner] = 1'b1;
      if (!(blocks_next == i_slot[owner].blocks && block_last_r)) begin
        bad_set[owner] = 1'b1;
      end
    end
    if (claim) begin
      arrived_set[owner] = 1'b1;
      bad_set[owner] = 1'b1;
    end
    if (mx_mismatch) begin
      bad_set[owner] = 1'b1;
    end
    if (fold_parity_bad || fold_stash_bad) begin
      bad_set[fold.slot] = 1'b1;
    end
    if (stash_overflow) begin
      bad_set[cvt_slot] = 1'b1;
    end
  end

  // Update per-slot state; a start clears its slot. The arrival and in-flight counts are
  // voted, because an upset there stops the slot for ever.
  typedef struct packed {
    logic [SLOTS-1:0]               arrived;
    logic [SLOTS-1:0][FLIGHT_W-1:0] flight;
  } slot_ctl_t;

  slot_ctl_t                          slot_ctl;
  slot_ctl_t                          slot_ctl_nxt;
  logic      [SLOTS-1:0][BLOCK_W-1:0] blocks_nxt;

  always_comb begin
    slot_ctl_nxt.arrived = arrived;
    slot_ctl_nxt.flight = flight;
    blocks_nxt = blocks_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_start[s]) begin
        slot_ctl_nxt.arrived[s] = 1'b0;
        slot_ctl_nxt.flight[s] = '0;
        blocks_nxt[s] = '0;
      end else begin
        if (arrived_set[s]) begin
          slot_ctl_nxt.arrived[s] = 1'b1;
        end
        if (block_end && owned && owner == SLOT_W'(s)) begin
          blocks_nxt[s] = blocks_next;
        end
        slot_ctl_nxt.flight[s] = flight[s] + FLIGHT_W'(flight_inc[s]) - FLIGHT_W'(flight_dec[s]);
      end
    end
  end

  assign arrived = slot_ctl.arrived;
  assign flight  = slot_ctl.flight;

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
      blocks_r <= '0;
    end else begin
      blocks_r <= blocks_nxt;
    end
  end

  // Write the bank: clear at a start, preload the half's share of a line, folded sums
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (i_start[s] && !i_start_keep) begin
        buf_r[s] <= '0;
      end else begin
        if (i_pre_valid && i_pre_slot == SLOT_W'(s)) begin
          for (int c = 0; c < HALF_COLS; c++) begin
            if (line_of(HALF_IDX_W'(c)) == i_pre_line) begin
              buf_r[s][c] <= make_entry(i_pre_data[(COL_BASE+c)%LINE_VALS]);
            end
          end
        end
        if (write_valid && write_slot == SLOT_W'(s)) begin
          buf_r[s][write_col] <= make_entry(write_value);
        end
      end
    end
  end

  assign o_buf = buf_r;
  assign o_arrived = arrived;
  assign o_bad_set = bad_set;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_settled[s] = flight[s] == '0;
    end
  end

  // The stash count is read only by checks
  logic unused;
  assign unused = ^stash_count;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A fold never meets a preload of the same line
  assert property (write_valid && i_pre_valid |-> !(write_slot == i_pre_slot && line_of(
      write_col
  ) == i_pre_line));

  // Integer and FP folds never finish together
  assert property (!(int_valid && fp_valid));

  // The tracked folds finish with the FP adder
  assert property (fp_valid == (stage_valid[FOLD_LAT] && stage_fp[FOLD_LAT]));
  assert property (fp_valid |-> fp_tag == stage_tag[FOLD_LAT]);

  // The fold loop of an entry closes FOLD_LOOP cycles after its read, with no forwarding
  assert property (stash_pop |-> ##(FOLD_LOOP-1) write_valid && write_col == $past(
      head_col, FOLD_LOOP - 1
  ) && write_slot == $past(
      head_slot, FOLD_LOOP - 1
  ));

  // Blocks of one half start at least MIN_REVISIT cycles apart, so an entry comes back only
  // after its fold loop has closed. A block with a missing drain can end early and is left
  // out of the count.
  localparam int unsigned SINCE_W = $clog2(MIN_REVISIT + 1);

  logic [SINCE_W-1:0] since_start_r;
  logic               started_r;
  logic               whole_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_start_r <= '0;
      started_r <= 1'b0;
      whole_r <= 1'b0;
    end else begin
      if (block_start) begin
        since_start_r <= '0;
        started_r <= 1'b1;
      end else if (since_start_r != SINCE_W'(MIN_REVISIT)) begin
        since_start_r <= since_start_r + 1'b1;
      end
      if (block_start) begin
        whole_r <= 1'b1;
      end else if (fill || abandon) begin
        whole_r <= 1'b0;
      end
    end
  end

  a_revisit :
  assert property (block_start && started_r && whole_r |-> since_start_r >= SINCE_W'(MIN_REVISIT - 1))
  else $error("abx_acc_half: blocks %0d cycles apart", since_start_r + 1);

  // In-flight counts never wrap
  for (genvar s = 0; s < SLOTS; s++) begin : g_flight
    assert property (flight_dec[s] && !flight_inc[s] |-> flight[s] != '0);
    assert property (i_start[s] |-> flight[s] == '0);
  end

  // Drained values always find room in the stash
  assert property (!stash_overflow)
  else $error("abx_acc_half: stash overflow");

  // A dropped pass owns no drain
  assert property (cvt_in |-> !i_slot[owner].skipped);

  // A block skips ahead of the current pass only on two drains that agree
  assert property (block_start && switch_pass |-> next_agrees);

`endif

endmodule
