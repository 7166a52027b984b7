// Write engine staging reader

module abx_wdma_read
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_row_valid,
    output logic                        o_row_ready,
    input  wr_row_t                     i_row,
    input  logic       [   NUM_CTX-1:0] i_ctx_abort,
    output logic                        o_sp_valid,
    input  logic                        i_sp_ready,
    output sp_req_t                     o_sp_req,
    input  logic                        i_sp_rsp_valid,
    input  sp_rsp_t                     i_sp_rsp,
    output logic                        o_created_valid,
    output ctx_t                        o_created_ctx,
    output qid_t                        o_created_qid,
    output logic                        o_dburst_valid,
    output wr_dburst_t                  o_dburst,
    output logic                        o_dburst_complete,
    input  logic                        i_dburst_pop,
    output logic                        o_wbuf_we,
    output logic       [    WBUF_W-1:0] o_wbuf_addr,
    output wr_beat_t                    o_wbuf_beat,
    input  logic       [WBUF_CNT_W-1:0] i_wbuf_freed,
    output logic                        o_rb_end_valid,
    output ctx_t                        o_rb_end_ctx,
    output logic                        o_rb_end_job_last,
    output logic                        o_slot_free_valid,
    output logic                        o_slot_free,
    output logic                        o_poison_valid,
    output ctx_t                        o_poison_ctx
);

  localparam int unsigned DB_COUNT_W = $clog2(DBURST_DEPTH + 1);
  localparam int unsigned FILL_W = WBUF_CNT_W;
  localparam int unsigned SPLIT_W = (PAGE_LINE_W + 1 > ROW_BEATS_W) ? PAGE_LINE_W + 1 : ROW_BEATS_W;

  // A row split at a page end opens two bursts, and a row is taken only while
  // both fit beside the bursts already queued
  if (DBURST_DEPTH < 3) begin : g_check_depth
    $error("abx_wdma_read: WR_DBURST_DEPTH must be at least 3");
  end

  typedef logic [STRB_W-1:0] byte_mask_t;

  // Rotate left by whole bytes, so byte 0 lands on byte off
  function automatic line_t rotate_up(line_t data, logic [OFF_W-1:0] off);
    line_t result;
    result = data;
    for (int k = 0; k < OFF_W; k++) begin
      if (off[k]) begin
        result = (result << (8 << k)) | (result >> (LINE_W - (8 << k)));
      end
    end
    return result;
  endfunction

  function automatic byte_mask_t bytes_below(logic [OFF_W:0] count);
    byte_mask_t mask;
    for (int i = 0; i < STRB_W; i++) begin
      mask[i] = (OFF_W + 1)'(i) < count;
    end
    return mask;
  endfunction

  function automatic line_t bit_mask(byte_mask_t mask);
    line_t bits;
    for (int i = 0; i < STRB_W; i++) begin
      bits[8*i+:8] = {8{mask[i]}};
    end
    return bits;
  endfunction

  // Row shape
  logic       [      OFF_W-1:0] row_off;
  logic       [  ROW_BYTES_W:0] row_end;
  logic       [ROW_BEATS_W-1:0] row_lines;
  logic       [ROW_BEATS_W-1:0] row_span;
  logic       [ROW_BEATS_W-1:0] row_beats;
  logic       [    SPLIT_W-1:0] page_left;
  logic                         row_split;
  logic       [ROW_BEATS_W-1:0] first_beats;
  logic       [        OFF_W:0] row_end_pos;
  logic                         row_partial;
  logic                         row_dead;

  // Reservation stage
  logic                         second_r;
  wr_dburst_t                   second_burst_r;
  logic                         reserve;
  logic                         skip;
  logic                         pass;
  logic                         dead_next;
  logic       [ WBUF_CNT_W-1:0] wbuf_free_r;
  logic                         db_push;
  logic                         db_ready;
  logic       [ DB_COUNT_W-1:0] db_count;
  logic                         room;

  // Open burst that the next row of the block may extend
  logic                         link_r;
  logic                         held_r;
  logic                         open_r;
  wr_dburst_t                   open_burst_r;
  logic                         new_valid;
  wr_dburst_t                   new_burst;
  logic                         extend;
  logic                         close;

  // Reserved rows waiting for the issue stage
  logic                         row_take;
  wr_issue_t                    row_issue;
  logic                         queue_ready;
  logic                         queue_valid;
  wr_issue_t                    queue_head;
  logic       [            1:0] queue_count;
  logic                         issue_load;

  // Issue stage
  logic                         issue_valid_r;
  wr_issue_t                    issue_r;
  logic       [ROW_BEATS_W-1:0] line_r;
  logic                         last_line_r;
  logic                         flush_r;
  logic                         issue_done;
  logic                         sp_accept;
  logic                         issue_read;
  logic                         issue_emit;
  logic                         token_valid;
  wr_token_t                    token;

  // Request slice in front of the scratchpad
  typedef struct packed {
    wr_token_t  token;
    line_addr_t addr;
  } sp_entry_t;

  logic                         slice_ready;
  sp_entry_t                    slice_in;
  logic                         slice_valid;
  sp_entry_t                    slice_head;
  logic                         slice_pop;

  // Line pipe and realignment
  logic                         pipe_valid;
  wr_token_t                    pipe_token;
  logic                         t1_valid_r;
  wr_token_t                    t1_token_r;
  line_t                        t1_rot_r;
  logic                         t1_poison_r;
  line_t                        residue_r;
  logic                         residue_poison_r;
  wr_beat_t                     built;
  wr_beat_t                     beat;
  logic                         held_valid_r;
  wr_beat_t                     held_beat_r;
  logic       [     WBUF_W-1:0] wr_ptr_r;
  logic       [     FILL_W-1:0] filled_r;

  // Work out the beats of the row and its 4 KiB split. A row that continues a
  // row ending inside a line shares that line's beat, which is already reserved.
  assign row_off = i_row.addr[OFF_W-1:0];
  assign row_end = (ROW_BYTES_W + 1)'(row_off) + (ROW_BYTES_W + 1)'(i_row.row_bytes) - 1'b1;
  assign row_lines = ROW_BEATS_W'((i_row.row_bytes - 1'b1) >> LINE_SHIFT) + 1'b1;
  assign row_span = ROW_BEATS_W'(row_end >> LINE_SHIFT) + 1'b1;
  assign row_beats = row_span - ROW_BEATS_W'(held_r);
  assign page_left = SPLIT_W'(PAGE_LINES) - SPLIT_W'(i_row.addr[PAGE_SHIFT-1:LINE_SHIFT]);
  assign row_split = SPLIT_W'(row_span) > page_left;
  assign first_beats = row_split ? ROW_BEATS_W'(page_left) : row_span;
  assign row_end_pos = (OFF_W + 1)'(row_end[OFF_W-1:0]) + 1'b1;
  assign row_partial = row_end_pos != (OFF_W + 1)'(LINE_BYTES);
  assign row_dead = i_ctx_abort[i_row.ctx];

  // Reserve W buffer room and burst records, then hand the row on. A dead row
  // after a held beat goes on as well, to write that beat out.
  assign room = wbuf_free_r >= WBUF_CNT_W'(row_beats) && db_count <= DB_COUNT_W'(DBURST_DEPTH - 2)
                && db_ready;
  assign pass = queue_ready;
  assign skip = i_row_valid && !second_r && !i_row.end_only && row_dead && !i_row.rb_last
                && !held_r;
  assign reserve = i_row_valid && !second_r && !i_row.end_only && !row_dead && room && pass;
  assign dead_next = i_row_valid && !second_r && (i_row.end_only || row_dead);
  assign o_row_ready = skip || (dead_next && pass) || reserve;

  // Extend the open burst with the row that continues it, unless the row starts
  // a new page, or open a burst for the row or for its part past the page end
  assign new_valid = reserve || second_r;
  assign extend = reserve && link_r && (held_r || i_row.addr[PAGE_SHIFT-1:LINE_SHIFT] != '0);

  always_comb begin
    new_burst.ctx = i_row.ctx;
    new_burst.qid = i_row.qid;
    new_burst.line_addr = i_row.addr[AXI_ADDR_W-1:LINE_SHIFT];
    new_burst.beats = BURST_W'(first_beats);
    if (second_r) begin
      new_burst = second_burst_r;
    end
  end

  // Send the open burst when a new one opens, when no row of the block can
  // extend it, or when the row after it is dead
  assign close   = open_r && db_ready && (!link_r || (dead_next && pass));
  assign db_push = new_valid ? open_r && !extend : close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      link_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      if (new_valid) begin
        open_r <= 1'b1;
      end else if (db_push) begin
        open_r <= 1'b0;
      end
      if (reserve) begin
        link_r <= i_row.joins_next;
        held_r <= i_row.joins_next && row_partial;
      end else if (dead_next && o_row_ready) begin
        link_r <= 1'b0;
        held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (extend) begin
      open_burst_r.beats <= open_burst_r.beats + BURST_W'(first_beats) - BURST_W'(held_r);
    end else if (new_valid) begin
      open_burst_r <= new_burst;
    end
  end

  // Count a burst when it opens, ahead of its beats and block end
  assign o_created_valid = new_valid && !extend;
  assign o_created_ctx   = new_burst.ctx;
  assign o_created_qid   = new_burst.qid;

  abx_fifo_ram #(
      .WIDTH($bits(wr_dburst_t)),
      .DEPTH(DBURST_DEPTH)
  ) u_dburst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(db_push),
      .o_ready(db_ready),
      .i_data (open_burst_r),
      .o_valid(o_dburst_valid),
      .i_ready(i_dburst_pop),
      .o_data (o_dburst),
      .o_count(db_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
      wbuf_free_r <= WBUF_CNT_W'(WBUF_BEATS);
    end else begin
      second_r <= reserve && row_split;
      wbuf_free_r <= wbuf_free_r - (reserve ? WBUF_CNT_W'(row_beats) : '0) + i_wbuf_freed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reserve) begin
      second_burst_r.ctx <= i_row.ctx;
      second_burst_r.qid <= i_row.qid;
      // The part past the split starts on the next page's first line
      second_burst_r.line_addr <= {i_row.addr[AXI_ADDR_W-1:PAGE_SHIFT] + 1'b1, PAGE_LINE_W'(0)};
      second_burst_r.beats <= BURST_W'(row_span - first_beats);
    end
  end

  // Read the row's staging lines, then a beat without a line if the row
  // ends in one more beat than it has lines
  assign issue_done = issue_emit
                      && (issue_r.end_only ? 1'b1
                          : flush_r ? 1'b1
                          : (last_line_r && !issue_r.extra));

  // Queue each reserved row for the issue stage. The queue keeps the
  // scratchpad ready out of the reservation, because that ready comes from
  // the bank arbiter late in the cycle.
  assign row_take = i_row_valid && o_row_ready && !skip;

  always_comb begin
    row_issue.end_only = i_row.end_only || row_dead;
    row_issue.ctx = i_row.ctx;
    row_issue.slot = i_row.slot;
    row_issue.row = i_row.row;
    row_issue.lines = row_lines;
    row_issue.extra = row_span != row_lines;
    row_issue.off = row_off;
    row_issue.end_pos = row_end_pos;
    row_issue.merge = reserve && held_r;
    row_issue.hold = reserve && i_row.joins_next && row_partial;
    row_issue.release_held = !reserve && held_r;
    row_issue.rb_last = i_row.rb_last;
    row_issue.job_last = i_row.job_last && !(i_row.end_only || row_dead);
  end

  abx_fifo #(
      .WIDTH($bits(wr_issue_t)),
      .DEPTH(2)
  ) u_issue_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_take),
      .o_ready(queue_ready),
      .i_data (row_issue),
      .o_valid(queue_valid),
      .i_ready(issue_load),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign issue_load = queue_valid && (!issue_valid_r || issue_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      if (issue_load) begin
        issue_valid_r <= 1'b1;
      end else if (issue_done) begin
        issue_valid_r <= 1'b0;
      end
      // A dead row skipped beside the last read must not cancel the flush beat
      if (sp_accept && last_line_r && issue_r.extra) begin
        flush_r <= 1'b1;
      end else if (issue_emit) begin
        flush_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      issue_r <= queue_head;
      line_r <= '0;
      last_line_r <= queue_head.lines == ROW_BEATS_W'(1);
    end else if (sp_accept) begin
      line_r <= line_r + 1'b1;
      last_line_r <= (ROW_BEATS_W + 1)'(line_r) + (ROW_BEATS_W + 1)'(2) == (ROW_BEATS_W + 1)'(issue_r.lines);
    end
  end

  // Each step of the issue stage hands one token to the slice: a line read, a flush beat
  // or a block end
  assign issue_read = issue_valid_r && !issue_r.end_only && !flush_r;
  assign issue_emit = issue_valid_r && slice_ready;
  assign sp_accept  = issue_emit && issue_read;
  assign token_valid = issue_emit;

  always_comb begin
    token.read = sp_accept;
    token.beat = !issue_r.end_only || issue_r.release_held;
    token.first = sp_accept && line_r == '0;
    token.last = flush_r || (sp_accept && last_line_r && !issue_r.extra);
    token.off = issue_r.off;
    token.end_pos = issue_r.end_pos;
    token.merge = issue_r.merge && token.first;
    token.hold = issue_r.hold && token.last;
    token.release_held = issue_r.release_held;
    token.ctx = issue_r.ctx;
    token.rb_end = issue_r.rb_last && (issue_r.end_only || token.last);
    token.slot = issue_r.slot;
    token.job_last = issue_r.job_last;
  end

  // Pass reads and their tokens through a register slice in order. The scratchpad's ready
  // comes late in the cycle from the bank arbiter, after the other requesters' addresses,
  // so it only moves the slice and the token pipe, never the issue stage.
  assign slice_in.token = token;
  assign slice_in.addr = line_addr_t'(STAGE_BASE + int'(issue_r.slot) * STAGE_SLOT_LINES
                                      + int'(issue_r.row) * STAGE_ROW_LINES + int'(line_r));

  abx_reg_slice #(
      .WIDTH($bits(sp_entry_t))
  ) u_sp_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(token_valid),
      .o_ready(slice_ready),
      .i_data (slice_in),
      .o_valid(slice_valid),
      .i_ready(slice_pop),
      .o_data (slice_head)
  );

  assign o_sp_valid = slice_valid && slice_head.token.read;
  assign slice_pop = slice_valid && (!slice_head.token.read || i_sp_ready);

  always_comb begin
    o_sp_req = '0;
    o_sp_req.we = 1'b0;
    o_sp_req.addr = slice_head.addr;
  end

  abx_pipe #(
      .WIDTH ($bits(wr_token_t)),
      .STAGES(SPAD_RD_LAT)
  ) u_token_pipe (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slice_pop),
      .i_data (slice_head.token),
      .o_valid(pipe_valid),
      .o_data (pipe_token)
  );

  // Rotate the returned line to the row's byte offset in D
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= pipe_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_valid) begin
      t1_token_r <= pipe_token;
      t1_rot_r <= rotate_up(i_sp_rsp.rdata, pipe_token.off);
      t1_poison_r <= pipe_token.read && i_sp_rsp.poison;
    end
  end

  // Build the beat from the previous line's tail and this line's head
  always_comb begin
    byte_mask_t low;
    byte_mask_t strb;
    low  = bytes_below((OFF_W + 1)'(t1_token_r.off));
    strb = '0;
    if (!t1_token_r.first && !residue_poison_r) begin
      strb = strb | low;
    end
    if (t1_token_r.read && !t1_poison_r) begin
      strb = strb | ~low;
    end
    if (t1_token_r.last) begin
      strb = strb & bytes_below(t1_token_r.end_pos);
    end
    built.strb = strb;
    built.data = (residue_r & bit_mask(low)) | (t1_rot_r & ~bit_mask(low));
  end

  // Fill the held tail of the previous row with this row's head, or write the
  // held beat alone after the row that would have continued it died
  always_comb begin
    beat = built;
    if (t1_token_r.merge) begin
      beat.strb = built.strb | held_beat_r.strb;
      beat.data = (held_beat_r.data & bit_mask(held_beat_r.strb)) |
          (built.data & ~bit_mask(held_beat_r.strb));
    end
    if (t1_token_r.release_held) begin
      beat = held_beat_r;
    end
  end

  // Hold a row's last beat when it ends inside a line and the next row goes on there
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (t1_valid_r && t1_token_r.hold) begin
      held_valid_r <= 1'b1;
    end else if (t1_valid_r && (t1_token_r.merge || t1_token_r.release_held)) begin
      held_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r && t1_token_r.hold) begin
      held_beat_r <= beat;
    end
  end

  assign o_wbuf_beat = beat;
  assign o_wbuf_we   = t1_valid_r && t1_token_r.beat && !t1_token_r.hold;
  assign o_wbuf_addr = wr_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      filled_r <= '0;
    end else begin
      if (o_wbuf_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      filled_r <= filled_r + FILL_W'(o_wbuf_we) - (i_dburst_pop ? FILL_W'(o_dburst.beats) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r && t1_token_r.read) begin
      residue_r <= t1_rot_r;
      residue_poison_r <= t1_poison_r;
    end
  end

  assign o_dburst_complete = filled_r >= FILL_W'(o_dburst.beats);

  // Report block ends, freed slots and poisoned lines
  assign o_rb_end_valid = t1_valid_r && t1_token_r.rb_end;
  assign o_rb_end_ctx = t1_token_r.ctx;
  assign o_rb_end_job_last = t1_token_r.job_last;
  assign o_slot_free_valid = o_rb_end_valid;
  assign o_slot_free = t1_token_r.slot;
  assign o_poison_valid = t1_valid_r && t1_poison_r;
  assign o_poison_ctx = t1_token_r.ctx;

  logic unused;
  assign unused = ^{i_sp_rsp.corrected, i_row.addr[PAGE_SHIFT-1:0], queue_count};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sp_rsp_valid == (pipe_valid && pipe_token.read));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) db_push |-> db_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_valid_r && !issue_r.end_only |-> last_line_r == (line_r == issue_r.lines - 1'b1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) db_push |-> open_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_r |-> open_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> link_r);

  // A joined burst stays inside its page and grows only at its end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> 32'(open_burst_r.line_addr[PAGE_LINE_W-1:0]) + 32'(open_burst_r.beats)
               <= 32'(PAGE_LINES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    extend |-> i_row.addr[AXI_ADDR_W-1:LINE_SHIFT] + ADDR_LINE_W'(held_r)
               == open_burst_r.line_addr + ADDR_LINE_W'(open_burst_r.beats));

  // A held beat is filled or written out exactly once, and the two rows'
  // strobes never overlap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t1_valid_r && (t1_token_r.merge || t1_token_r.release_held) |-> held_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t1_valid_r && t1_token_r.hold && !t1_token_r.merge |-> !held_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t1_valid_r && t1_token_r.merge |-> (built.strb & held_beat_r.strb) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t1_valid_r && t1_token_r.hold |-> t1_token_r.last && t1_token_r.beat);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wbuf_free_r <= WBUF_CNT_W'(WBUF_BEATS));

  // With no burst open or queued, every beat written has been sent or discarded
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    db_count == '0 && !open_r |-> filled_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dburst_pop |-> o_dburst_valid && o_dburst_complete);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(
      o_sp_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_valid && !i_row.end_only |-> i_row.row_bytes != '0
                                       && i_row.row_bytes <= ROW_BYTES_W'(ROW_BYTES_MAX));
`endif

endmodule
