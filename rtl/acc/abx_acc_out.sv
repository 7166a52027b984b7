// Accumulator writeback and stream

module abx_acc_out
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
(
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  slot_idx_t                                               i_head,
    input  slot_state_e                                             i_state,
    input  slot_pass_t                                              i_pass,
    input  logic                                                    i_aborted,
    input  entry_t      [ARRAY_ROWS-1:0][SLOTS-1:0][ARRAY_COLS-1:0] i_buf,
    output logic                                                    o_sp_valid,
    input  logic                                                    i_sp_ready,
    output sp_req_t                                                 o_sp_req,
    output logic                                                    o_out_valid,
    input  logic                                                    i_out_ready,
    output acc_out_t                                                o_out,
    output logic                                                    o_head_out,
    output logic        [       ROW_W:0]                            o_rd_row,
    output logic                                                    o_write_end,
    output logic                                                    o_write_waiting,
    output logic                                                    o_out_take,
    output logic                                                    o_stream_end,
    output logic                                                    o_out_waiting,
    output logic                                                    o_parity_hit
);

  localparam int unsigned BEATS = (ARRAY_COLS + POST_LANES - 1) / POST_LANES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned HOLD_VALS = (LINE_VALS > POST_LANES) ? LINE_VALS : POST_LANES;

  // Writeback, stream and row read walk of the head slot, voted
  typedef struct packed {
    logic [ROW_W:0]        wb_row;
    logic [LINE_IDX_W-1:0] wb_line;
    logic [ROW_W:0]        st_row;
    logic [BEAT_W-1:0]     st_beat;
    logic [ROW_W:0]        rd_row;
    logic                  row_valid;
    logic                  out_presented;
    logic                  wb_presented;
  } walk_t;

  walk_t                         walk;
  walk_t                         walk_nxt;
  logic                          wb_req;
  logic                          wb_take;
  logic                          wb_last;
  logic                          out_take;
  logic                          st_last;
  logic                          st_row_last;
  logic                          head_out;
  entry_t [      ARRAY_COLS-1:0] row_r;
  logic                          row_load;
  logic                          row_pop;
  logic   [         COL_IDX_W:0] beat_col;
  logic   [         COL_IDX_W:0] cols_left;
  entry_t [BEATS*POST_LANES-1:0] row_padded;
  entry_t [      POST_LANES-1:0] beat_entries;
  entry_t [       HOLD_VALS-1:0] live_vals;
  entry_t [       HOLD_VALS-1:0] held_vals;
  entry_t [       HOLD_VALS-1:0] shown_vals;
  logic                          presented;

  assign head_out = i_state == SL_WRITE || i_state == SL_STREAM;
  assign wb_req = i_state == SL_WRITE && walk.row_valid && !i_aborted;
  assign o_sp_valid = walk.wb_presented || wb_req;
  assign wb_take = o_sp_valid && i_sp_ready;
  assign out_take = o_out_valid && i_out_ready;

  // Read the head slot's rows one ahead of the writeback and the stream. The register keeps
  // the wide row mux out of the scratchpad write data and the beat to post.
  assign row_pop = (wb_take && walk.wb_line == LINE_IDX_W'(ROW_LINES - 1)) ||
      (i_state == SL_STREAM && out_take && st_row_last);
  assign row_load = head_out && walk.rd_row < i_pass.rows && (!walk.row_valid || row_pop);

  always_ff @(posedge i_clk) begin
    if (row_load) begin
      row_r <= i_buf[walk.rd_row[ROW_W-1:0]][i_head];
    end
  end

  // Cut the row into beats of POST_LANES values
  assign row_padded = (BEATS * POST_LANES * ENTRY_W)'(row_r);
  assign beat_entries = row_padded[int'(walk.st_beat)*POST_LANES+:POST_LANES];
  assign beat_col = (COL_IDX_W + 1)'(int'(walk.st_beat) * POST_LANES);
  assign cols_left = i_pass.cols - beat_col;
  assign st_row_last = cols_left <= (COL_IDX_W + 1)'(POST_LANES);
  assign st_last = st_row_last && walk.st_row + 1'b1 == i_pass.rows;
  assign wb_last = walk.wb_row + 1'b1 == i_pass.rows && walk.wb_line == LINE_IDX_W'(ROW_LINES - 1);

  // Pick the line or beat that the request carries
  always_comb begin
    live_vals = '0;
    if (i_state == SL_WRITE) begin
      for (int v = 0; v < LINE_VALS; v++) begin
        live_vals[v] = row_r[int'(walk.wb_line)*LINE_VALS+v];
      end
    end else begin
      for (int v = 0; v < POST_LANES; v++) begin
        live_vals[v] = beat_entries[v];
      end
    end
  end

  // Hold the values of a refused request in a voted register, so an upset of the row
  // register cannot change a request that waits
  assign presented = walk.wb_presented || walk.out_presented;

  abx_vote #(
      .WIDTH(HOLD_VALS * ENTRY_W)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (presented ? held_vals : live_vals),
      .o_q    (held_vals)
  );

  assign shown_vals = presented ? held_vals : live_vals;

  // Write one line of partial sums
  always_comb begin
    o_sp_req = '0;
    o_sp_req.we = 1'b1;
    o_sp_req.cw_en = '1;
    o_sp_req.addr = psum_line(i_pass.tile, walk.wb_row[ROW_W-1:0], walk.wb_line);
    for (int v = 0; v < LINE_VALS; v++) begin
      o_sp_req.wdata[32*v+:32] = shown_vals[v][31:0];
    end
  end

  // Check entry parity of every value that leaves
  always_comb begin
    o_parity_hit = 1'b0;
    if (wb_take) begin
      for (int v = 0; v < LINE_VALS; v++) begin
        if (entry_bad(shown_vals[v])) begin
          o_parity_hit = 1'b1;
        end
      end
    end
    if (out_take) begin
      for (int v = 0; v < POST_LANES; v++) begin
        if (v < int'(o_out.count) && entry_bad(shown_vals[v])) begin
          o_parity_hit = 1'b1;
        end
      end
    end
  end

  // Stream the row to post, POST_LANES values a beat
  assign o_out_valid = walk.out_presented ||
      (((i_state == SL_STREAM && walk.row_valid) || i_state == SL_OPEN) && !i_aborted);

  always_comb begin
    o_out = '0;
    o_out.ctx = i_pass.ctx;
    o_out.is_fp = is_fp(i_pass.fmt);
    o_out.m = i_pass.m0 + 16'(i_pass.tile_m) + 16'(walk.st_row);
    o_out.n0 = i_pass.n0 + 16'(i_pass.tile_n) + 16'(beat_col);
    o_out.count = st_row_last ? (POST_W + 1)'(cols_left) : (POST_W + 1)'(POST_LANES);
    o_out.vec_half = i_pass.vec_half;
    o_out.row_last = st_row_last;
    o_out.tile_last = st_last;
    o_out.job_last = st_last && i_pass.job_last;
    for (int v = 0; v < POST_LANES; v++) begin
      o_out.data[v] = shown_vals[v][31:0];
    end

    // A bad pass of the last K step sends one empty beat in its place, so post opens the
    // row block in pass order and the retried tile lands in the same staging slot
    if (i_state == SL_OPEN) begin
      o_out.count = '0;
      o_out.row_last = 1'b0;
      o_out.tile_last = 1'b0;
      o_out.job_last = 1'b0;
    end
  end

  // Step the walk
  always_comb begin
    walk_nxt = walk;
    walk_nxt.out_presented = o_out_valid && !i_out_ready;
    walk_nxt.wb_presented = o_sp_valid && !i_sp_ready;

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

    if (i_state != SL_WRITE) begin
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

    if (i_state != SL_STREAM) begin
      walk_nxt.st_row  = '0;
      walk_nxt.st_beat = '0;
    end else if (out_take) begin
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

  assign o_head_out = head_out;
  assign o_rd_row = walk.rd_row;
  assign o_write_end = wb_take && wb_last;
  assign o_write_waiting = walk.wb_presented;
  assign o_out_take = out_take;
  assign o_stream_end = out_take && st_last;
  assign o_out_waiting = walk.out_presented;

  // The pass number, K length and retry flags are the slot's own business
  logic unused;
  assign unused = ^{i_pass.id, i_pass.k_len, i_pass.last_k, i_pass.retry};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshakes hold
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  assert property (o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out));

  // Writeback and stream take only a loaded row
  assert property (wb_take |-> walk.row_valid);
  assert property (o_out_valid && i_state == SL_STREAM |-> walk.row_valid);

  // A request waits in one state at a time
  assert property (!(walk.wb_presented && walk.out_presented));
`endif

endmodule
