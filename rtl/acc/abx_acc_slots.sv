// Accumulator pass bookkeeping

module abx_acc_slots
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_acc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_accept,
    input  pass_t                        i_pass,
    input  logic        [   NUM_CTX-1:0] i_ctx_abort,
    input  logic                         i_skip_valid,
    input  logic        [PASS_SEQ_W-1:0] i_skip_seq,
    input  arr_err_t                     i_arr_err,
    input  logic        [     SLOTS-1:0] i_all_done,
    input  logic        [     SLOTS-1:0] i_any_bad,
    input  logic                         i_pre_active,
    input  logic                         i_pre_ready,
    input  slot_idx_t                    i_pre_slot,
    input  logic        [     SLOTS-1:0] i_pre_begin,
    input  logic                         i_pre_begin_any,
    input  ctx_t                         i_pre_ctx,
    input  logic                         i_pre_count_bad,
    input  logic                         i_rsp_expect,
    input  slot_idx_t                    i_rsp_slot,
    input  logic                         i_rsp_poison,
    input  logic                         i_rsp_aborted,
    input  logic                         i_write_end,
    input  logic                         i_write_waiting,
    input  logic                         i_out_take,
    input  logic                         i_stream_end,
    input  logic                         i_out_waiting,
    input  logic                         i_parity_hit,
    output slot_state_e [     SLOTS-1:0] o_state,
    output slot_idx_t                    o_head,
    output slot_idx_t                    o_next,
    output logic        [     SLOTS-1:0] o_pre_bad,
    output logic        [     SLOTS-1:0] o_aborted,
    output logic        [     SLOTS-1:0] o_start,
    output slot_pass_t  [     SLOTS-1:0] o_pass,
    output lane_slot_t  [     SLOTS-1:0] o_lane_slot,
    output logic                         o_pass_done_valid,
    output logic        [ PASS_ID_W-1:0] o_pass_done_id,
    output logic                         o_pass_done_bad,
    output logic        [   NUM_CTX-1:0] o_ctx_idle,
    output logic                         o_err_valid,
    output job_err_t                     o_err,
    output logic                         o_cnt_cksum
);

  localparam int unsigned SETTLE_W = $clog2(ERR_SETTLE + 1);
  localparam int unsigned PENDING_W = $clog2(2 * SLOTS + 1);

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

  ctl_t                       ctl;
  ctl_t                       ctl_nxt;
  slot_pass_t [    SLOTS-1:0] pass;
  slot_pass_t [    SLOTS-1:0] pass_nxt;
  logic       [    SLOTS-1:0] start;
  logic       [    SLOTS-1:0] slot_aborted;
  logic       [    SLOTS-1:0] err_sent_r;
  logic       [    SLOTS-1:0] parity_hit;
  logic       [    SLOTS-1:0] err_want;
  logic       [    SLOTS-1:0] cksum_hit;
  logic       [PENDING_W-1:0] cksum_pending_r;
  logic                       done_fire;

  // Blocks of 32 K in a pass, one for integer passes
  function automatic logic [BLOCK_W-1:0] pass_blocks(fmt_in_e fmt, logic [KSTEP_W-1:0] k_len);
    logic [KSTEP_W:0] rounded;
    rounded = {1'b0, k_len} + (KSTEP_W + 1)'(31);
    return is_fp(fmt) ? BLOCK_W'(rounded >> 5) : BLOCK_W'(1);
  endfunction

  // Describe each slot to the lanes
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_aborted[s] = ctl.state[s] != SL_FREE && (ctl.aborted[s] || i_ctx_abort[pass[s].ctx]);
      start[s] = i_accept && ctl.next == slot_idx_t'(s);
      o_lane_slot[s].active = ctl.state[s] != SL_FREE;
      o_lane_slot[s].skipped = ctl.skipped[s];
      o_lane_slot[s].seq = pass[s].id[PASS_SEQ_W-1:0];
      o_lane_slot[s].is_fp = is_fp(pass[s].fmt);
      o_lane_slot[s].mxfp4 = pass[s].fmt == FMT_MXFP4;
      o_lane_slot[s].blocks = pass_blocks(pass[s].fmt, pass[s].k_len);
    end
  end

  // Charge a parity error met at writeback or stream to the head slot
  always_comb begin
    parity_hit = '0;
    parity_hit[ctl.head] = i_parity_hit;
  end

  // Step each slot through fold, settle, writeback or stream, and done
  assign done_fire = ctl.state[ctl.head] == SL_DONE;

  always_comb begin
    ctl_nxt = ctl;
    if (i_accept) begin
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
      if (i_rsp_expect && i_rsp_slot == slot_idx_t'(s) && i_rsp_poison) begin
        ctl_nxt.failed[s] = 1'b1;
      end
      if (i_pre_count_bad && i_pre_slot == slot_idx_t'(s)) begin
        ctl_nxt.pre_bad[s] = 1'b1;
      end
      // An early preload may begin while the slot still writes back its last pass, which
      // no longer looks at these flags
      if (i_pre_begin[s]) begin
        ctl_nxt.failed[s]  = 1'b0;
        ctl_nxt.pre_bad[s] = 1'b0;
      end
      unique case (ctl.state[s])
        SL_FREE: begin
          if (start[s]) begin
            ctl_nxt.state[s] = SL_RUN;
            ctl_nxt.arr_bad[s] = 1'b0;
            ctl_nxt.failed[s] = i_pre_ready && ctl.failed[s];
            ctl_nxt.pre_bad[s] = i_pre_ready && ctl.pre_bad[s];
            ctl_nxt.aborted[s] = 1'b0;
            ctl_nxt.skipped[s] = 1'b0;
            ctl_nxt.bad[s] = 1'b0;
          end
        end
        SL_RUN: begin
          ctl_nxt.settle[s] = SETTLE_W'(ERR_SETTLE);
          if ((i_all_done[s] || ctl.skipped[s]) && !(i_pre_active && i_pre_slot == slot_idx_t'(s))) begin
            ctl_nxt.state[s] = SL_SETTLE;
          end
        end
        SL_SETTLE: begin
          ctl_nxt.settle[s] = ctl.settle[s] - 1'b1;
          if (ctl.settle[s] == '0) begin
            ctl_nxt.state[s] = SL_WAIT;
            ctl_nxt.bad[s]   = i_any_bad[s] || ctl.arr_bad[s] || ctl.pre_bad[s];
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
          if (i_write_end || (slot_aborted[s] && !i_write_waiting)) begin
            ctl_nxt.state[s] = SL_DONE;
          end
        end
        SL_STREAM: begin
          if (i_stream_end || (slot_aborted[s] && !i_out_waiting)) begin
            ctl_nxt.state[s] = SL_DONE;
          end
        end
        SL_OPEN: begin
          if (i_out_take || (slot_aborted[s] && !i_out_waiting)) begin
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
    assign pass_nxt[s] = start[s] ? pass_in : pass[s];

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
          (i_any_bad[s] || ctl.arr_bad[s] || ctl.pre_bad[s]) && !slot_aborted[s];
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

  assign poison_want = i_rsp_expect && i_rsp_poison && !i_rsp_aborted && !pre_err_sent_r;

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
        err_r.ctx <= i_pre_ctx;
        err_r.code <= ST_POISON;
        err_r.detail <= 8'd0;
        err_r.addr <= '0;
      end else if (err_want != '0) begin
        err_r.ctx <= pass[err_pick].ctx;
        err_r.code <= ST_CHECKSUM;
        err_r.detail <= CSUM_DETAIL_PARITY;
        err_r.addr <= '0;
      end
      if (i_pre_begin_any) begin
        pre_err_sent_r <= 1'b0;
      end else if (poison_want) begin
        pre_err_sent_r <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (start[s]) begin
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

  assign o_state = ctl.state;
  assign o_head = ctl.head;
  assign o_next = ctl.next;
  assign o_pre_bad = ctl.pre_bad;
  assign o_aborted = slot_aborted;
  assign o_start = start;
  assign o_pass = pass;

  // The operand fields of a pass are the feeder's, and the preload reads the first K step
  logic unused;
  assign unused = ^{
    i_pass.trans_a,
    i_pass.trans_b,
    i_pass.a_base,
    i_pass.b_base,
    i_pass.mx_a_base,
    i_pass.mx_b_base,
    i_pass.first_k,
    i_pass.rb_last
  };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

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
  assert property (i_accept |-> ctl.state[ctl.next] == SL_FREE);
  assert property (ctl.state[ctl.head] == SL_FREE |-> all_free);
`endif

endmodule
