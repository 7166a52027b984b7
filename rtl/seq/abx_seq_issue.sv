// Tile sequencer pass issue

module abx_seq_issue
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_seq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  step_t    [   HALVES-1:0] i_step,
    input  logic     [   HALVES-1:0] i_half_open,
    input  logic     [   HALVES-1:0] i_half_ready,
    input  logic     [   HALVES-1:0] i_half_stop,
    output logic                     o_cur_half,
    output logic                     o_issue_done_valid,
    output logic                     o_issue_done_half,
    output logic     [   HALVES-1:0] o_cnt_inc,
    output logic     [   HALVES-1:0] o_cnt_dec_done,
    output logic     [   HALVES-1:0] o_cnt_dec_drop,
    output logic                     o_pass_valid,
    input  logic                     i_feed_ready,
    input  logic                     i_acc_ready,
    output pass_t                    o_pass,
    input  logic                     i_pass_done_valid,
    input  logic     [PASS_ID_W-1:0] i_pass_done_id,
    input  logic                     i_pass_done_bad,
    input  logic     [  NUM_CTX-1:0] i_ctx_abort,
    output logic     [  NUM_CTX-1:0] o_ctx_busy,
    output logic                     o_commit_valid,
    output logic                     o_commit_half,
    output ctx_t                     o_commit_ctx,
    output logic     [  NUM_CTX-1:0] o_ctx_retry,
    output logic                     o_fail_valid,
    output ctx_t                     o_fail_ctx,
    output logic                     o_err_valid,
    output job_err_t                 o_err
);

  // Issue position within the current half
  logic                     half_r;
  logic     [     TM_W-1:0] tm_r;
  logic     [     TN_W-1:0] tn_r;
  logic     [     TM_W-1:0] tm_last;
  logic     [     TN_W-1:0] tn_last;
  logic     [   TILE_W-1:0] tile;
  logic                     half_abort;
  logic                     half_end;

  // Passes in flight, indexed by pass id
  logic     [ PASS_IDS-1:0] ent_valid_r;
  logic     [ PASS_IDS-1:0] ent_retry_wait_r;
  ctx_t                     ent_ctx_r        [PASS_IDS];
  logic     [ PASS_IDS-1:0] ent_half_r;
  logic     [   TILE_W-1:0] ent_tile_r       [PASS_IDS];
  logic     [ PASS_IDS-1:0] ent_retry_r;
  logic     [PASS_ID_W-1:0] id_next_r;
  logic                     id_free;

  // Partial-sum tiles with a pass outstanding
  logic     [    TILES-1:0] tile_busy_r;

  // Row bands of the last K step, numbered in issue order
  logic     [ PASS_IDS-1:0] ent_last_r;
  logic     [   BAND_W-1:0] ent_band_r       [PASS_IDS];
  logic     [   BAND_W-1:0] band_r;
  logic                     band_hold;

  // Retry selection
  logic     [ PASS_IDS-1:0] waiting;
  logic                     retry_any;
  logic     [PASS_ID_W-1:0] retry_low;
  logic     [PASS_ID_W-1:0] retry_id;
  logic                     retry_id_free;
  logic     [ PASS_IDS-1:0] retry_onehot;
  logic                     retry_abort;
  logic                     retry_go;
  logic                     retry_drop;

  // Pass completion
  ctx_t                     done_ctx;
  logic                     done_half;
  logic     [   TILE_W-1:0] done_tile;
  logic                     done_was_retry;
  logic                     done_again;
  logic                     done_final;
  logic                     done_fail;

  // Output stage
  logic                     out_free;
  logic                     normal_go;
  logic                     commit;
  logic                     gen_half;
  logic     [     TM_W-1:0] gen_tm;
  logic     [     TN_W-1:0] gen_tn;
  pass_t                    gen_pass;
  logic                     pass_valid_r;
  pass_t                    pass_r;
  logic     [  NUM_CTX-1:0] retry_pulse_r;
  logic                     err_valid_r;
  job_err_t                 err_r;

  // Build one pass from its K step and tile
  function automatic pass_t make_pass(step_t st, logic half, logic [TM_W-1:0] tm,
                                      logic [TN_W-1:0] tn, logic retry, logic [PASS_ID_W-1:0] id);
    pass_t pass;
    logic [SUPER_M_W-1:0] tile_m;
    logic [SUPER_N_W-1:0] tile_n;
    logic [SUPER_M_W-1:0] rows_left;
    logic [SUPER_N_W-1:0] cols_left;
    tile_m = SUPER_M_W'(tm) << ROWS_SHIFT;
    tile_n = SUPER_N_W'(tn) << COLS_SHIFT;
    rows_left = st.rows - tile_m;
    cols_left = st.cols - tile_n;
    pass = '0;
    pass.id = id;
    pass.ctx = st.ctx;
    pass.fmt = st.fmt;
    pass.trans_a = st.trans_a;
    pass.trans_b = st.trans_b;
    pass.a_base = half ? line_addr_t'(A_BASE + PANEL_A_LINES) : line_addr_t'(A_BASE);
    pass.b_base = half ? line_addr_t'(B_BASE + PANEL_B_LINES) : line_addr_t'(B_BASE);
    pass.mx_a_base = half ? line_addr_t'(MX_BASE + MX_HALF_LINES) : line_addr_t'(MX_BASE);
    pass.mx_b_base = half ? line_addr_t'(MX_BASE + MX_HALF_LINES + MX_A_LINES) :
        line_addr_t'(MX_BASE + MX_A_LINES);
    pass.tile_m = tile_m;
    pass.tile_n = tile_n;
    pass.k_len = st.k_len;
    pass.rows = (rows_left >= SUPER_M_W'(ARRAY_ROWS)) ? (ROW_W + 1)'(ARRAY_ROWS) :
        rows_left[ROW_W:0];
    pass.cols = (cols_left >= SUPER_N_W'(ARRAY_COLS)) ? (COL_W + 1)'(ARRAY_COLS) :
        cols_left[COL_W:0];
    pass.tile = {tm, tn};
    pass.first_k = st.first_k;
    pass.last_k = st.last_k;
    pass.retry = retry;
    pass.m0 = st.m0;
    pass.n0 = st.n0;
    pass.vec_half = st.vec_en && st.vec_idx;
    pass.rb_last = st.last_k && (tn == st.tn_last);
    pass.job_last = st.last_k && st.job_last && (tn == st.tn_last) && (tm == st.tm_last);
    return pass;
  endfunction

  // Next tile of the current half
  assign tm_last = i_step[half_r].tm_last;
  assign tn_last = i_step[half_r].tn_last;
  assign tile = {tm_r, tn_r};
  assign half_abort = i_half_open[half_r] && i_half_stop[half_r];
  assign half_end = (tm_r == tm_last) && (tn_r == tn_last);
  assign id_free = !ent_valid_r[id_next_r];

  // Pick a pass waiting for its retry
  assign waiting = ent_valid_r & ent_retry_wait_r;

  abx_prio_enc #(
      .N(PASS_IDS)
  ) u_retry_pick (
      .i_req   (waiting),
      .o_valid (retry_any),
      .o_idx   (retry_low),
      .o_onehot(retry_onehot)
  );

  // A retry waiting in the next id slot goes first and takes that slot again, because ids
  // are handed out in sequence and the slot would otherwise never free
  assign retry_id = waiting[id_next_r] ? id_next_r : retry_low;
  assign retry_id_free = id_free || (retry_id == id_next_r);

  assign retry_abort = i_ctx_abort[ent_ctx_r[retry_id]];

  // Hold a band of the last K step while a pass two bands back is still out. A retried pass
  // then meets at most one later band in post-processing, which has a staging slot for it.
  always_comb begin
    band_hold = 1'b0;
    for (int id = 0; id < PASS_IDS; id++) begin
      if (ent_valid_r[id] && ent_last_r[id] && ent_band_r[id] == band_r - BAND_W'(2)) begin
        band_hold = 1'b1;
      end
    end
    band_hold = band_hold && i_step[half_r].last_k;
  end

  // Issue retries first, then the tiles of the half in row-block order
  assign out_free = !pass_valid_r || (i_feed_ready && i_acc_ready);
  assign retry_go = retry_any && !retry_abort && out_free && retry_id_free;
  assign retry_drop = retry_any && retry_abort;
  assign normal_go = !retry_any && out_free && id_free && i_half_open[half_r] &&
      i_half_ready[half_r] && !i_half_stop[half_r] && !tile_busy_r[tile] && !band_hold;
  assign commit = retry_go || normal_go;

  assign gen_half = retry_any ? ent_half_r[retry_id] : half_r;
  assign gen_tm = retry_any ? ent_tile_r[retry_id][TILE_W-1-:TM_W] : tm_r;
  assign gen_tn = retry_any ? ent_tile_r[retry_id][TN_W-1:0] : tn_r;
  assign gen_pass = make_pass(i_step[gen_half], gen_half, gen_tm, gen_tn, retry_any, id_next_r);

  // Sort the answer: retry once, else retire
  assign done_ctx = ent_ctx_r[i_pass_done_id];
  assign done_half = ent_half_r[i_pass_done_id];
  assign done_tile = ent_tile_r[i_pass_done_id];
  assign done_was_retry = ent_retry_r[i_pass_done_id];
  assign done_again = i_pass_done_valid && i_pass_done_bad && !done_was_retry &&
      !i_ctx_abort[done_ctx];
  assign done_final = i_pass_done_valid && !done_again;
  assign done_fail = i_pass_done_valid && i_pass_done_bad && done_was_retry &&
      !i_ctx_abort[done_ctx];

  // Number the bands of the last K step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_r <= '0;
    end else if (normal_go && i_step[half_r].last_k && tn_r == tn_last) begin
      band_r <= band_r + 1'b1;
    end
  end

  // Walk tiles and halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
      tm_r   <= '0;
      tn_r   <= '0;
    end else if (half_abort || (normal_go && half_end)) begin
      half_r <= !half_r;
      tm_r   <= '0;
      tn_r   <= '0;
    end else if (normal_go) begin
      if (tn_r == tn_last) begin
        tn_r <= '0;
        tm_r <= tm_r + 1'b1;
      end else begin
        tn_r <= tn_r + 1'b1;
      end
    end
  end

  // Track passes in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r <= '0;
      ent_retry_wait_r <= '0;
      id_next_r <= '0;
      tile_busy_r <= '0;
    end else begin
      if (done_again) begin
        ent_retry_wait_r[i_pass_done_id] <= 1'b1;
      end
      if (done_final) begin
        ent_valid_r[i_pass_done_id] <= 1'b0;
        tile_busy_r[done_tile] <= 1'b0;
      end
      if (retry_go || retry_drop) begin
        ent_valid_r[retry_id] <= 1'b0;
        ent_retry_wait_r[retry_id] <= 1'b0;
      end
      if (retry_drop) begin
        tile_busy_r[ent_tile_r[retry_id]] <= 1'b0;
      end
      if (normal_go) begin
        tile_busy_r[tile] <= 1'b1;
      end
      if (commit) begin
        ent_valid_r[id_next_r] <= 1'b1;
        ent_retry_wait_r[id_next_r] <= 1'b0;
        id_next_r <= id_next_r + 1'b1;
      end
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    if (commit) begin
      ent_ctx_r[id_next_r]   <= gen_pass.ctx;
      ent_half_r[id_next_r]  <= gen_half;
      ent_tile_r[id_next_r]  <= gen_pass.tile;
      ent_retry_r[id_next_r] <= retry_any;
      ent_band_r[id_next_r]  <= retry_any ? ent_band_r[retry_id] : band_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_last_r <= '0;
    end else if (commit) begin
      ent_last_r[id_next_r] <= gen_pass.last_k;
    end
  end

  // Pass output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      pass_r <= '0;
    end else if (commit) begin
      pass_valid_r <= 1'b1;
      pass_r <= gen_pass;
    end else if (i_feed_ready && i_acc_ready) begin
      pass_valid_r <= 1'b0;
    end
  end

  // Report retries and a second mismatch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_pulse_r <= '0;
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      retry_pulse_r <= '0;
      if (retry_go) begin
        retry_pulse_r[ent_ctx_r[retry_id]] <= 1'b1;
      end
      err_valid_r <= done_fail;
      if (done_fail) begin
        err_r.ctx <= done_ctx;
        err_r.code <= ST_CHECKSUM;
        err_r.detail <= '0;
        err_r.addr <= '0;
      end
    end
  end

  // Contexts with a pass in flight or waiting for its retry
  always_comb begin
    o_ctx_busy = '0;
    for (int id = 0; id < PASS_IDS; id++) begin
      if (ent_valid_r[id]) begin
        o_ctx_busy[ent_ctx_r[id]] = 1'b1;
      end
    end
  end

  // Scoreboard events
  assign o_cur_half = half_r;
  assign o_issue_done_valid = half_abort || (normal_go && half_end);
  assign o_issue_done_half = half_r;
  assign o_cnt_inc = normal_go ? HALVES'(1) << half_r : '0;
  assign o_cnt_dec_done = done_final ? HALVES'(1) << done_half : '0;
  assign o_cnt_dec_drop = retry_drop ? HALVES'(1) << ent_half_r[retry_id] : '0;
  assign o_commit_valid = commit;
  assign o_commit_half = gen_half;
  assign o_commit_ctx = gen_pass.ctx;
  assign o_pass_valid = pass_valid_r;
  assign o_pass = pass_r;
  assign o_ctx_retry = retry_pulse_r;
  assign o_fail_valid = done_fail;
  assign o_fail_ctx = done_ctx;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Only the index of the retry pick is used
  logic unused_retry_onehot;
  assign unused_retry_onehot = ^retry_onehot;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Pass handshake holds
  assert property (o_pass_valid && !(i_feed_ready && i_acc_ready) |=> o_pass_valid && $stable(
      o_pass
  ));

  // Answers match a pass in flight that is not waiting for its retry
  assert property (i_pass_done_valid |-> ent_valid_r[i_pass_done_id] &&
                   !ent_retry_wait_r[i_pass_done_id]);

  // A tile has one pass at a time, and a retry owns its tile
  assert property (normal_go |-> !tile_busy_r[tile]);
  assert property (retry_go |-> tile_busy_r[ent_tile_r[retry_id]]);
  assert property (done_final |-> tile_busy_r[done_tile]);

  // A pass reads only a loaded half
  assert property (commit |-> i_half_ready[gen_half]);

  // Outstanding passes of the last K step span at most the current band and two before it
  for (genvar id = 0; id < PASS_IDS; id++) begin : g_band_check
    assert property (ent_valid_r[id] && ent_last_r[id] |-> band_r - ent_band_r[id] <= BAND_W'(2));
  end

  // Pass ids never alias
  assert property (normal_go |-> !ent_valid_r[id_next_r]);
  assert property (retry_go |-> !ent_valid_r[id_next_r] || retry_id == id_next_r);
`endif

endmodule
