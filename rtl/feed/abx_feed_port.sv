// Feeder scratchpad port

module abx_feed_port
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
  import abx_secded_pkg::*;
  import abx_spad_pkg::bank_t;
  import abx_spad_pkg::bank_of;
(
    input logic i_clk,
    input logic i_rst_n,

    // Line requests from the generator
    input  logic       i_op_valid,
    output logic       o_op_ready,
    input  op_t        i_op,
    input  line_addr_t i_addr,

    // Scratchpad requester port
    output logic    o_sp_valid,
    input  logic    i_sp_ready,
    output sp_req_t o_sp_req,
    input  logic    i_sp_rsp_valid,
    input  sp_rsp_t i_sp_rsp,

    // Bank that the other feeder port takes, as a register, and its value
    // in the next cycle. The bank of the line this port will show in the
    // next cycle, and that of a chunk's last line that this port cannot put
    // off.
    input  logic  i_avoid_valid,
    input  bank_t i_avoid_bank,
    input  logic  i_avoid_nxt_valid,
    input  bank_t i_avoid_nxt_bank,
    output logic  o_next_valid,
    output bank_t o_next_bank,
    output logic  o_stuck_valid,
    output bank_t o_stuck_bank,

    // Responses in request order
    output logic o_rsp_valid,
    input  logic i_rsp_pop,
    output rsp_t o_rsp
);

  localparam int unsigned OP_BITS = $bits(op_t);
  localparam int unsigned REQ_CHECK_W = ((OP_BITS + DATA_W - 1) / DATA_W) * CHECK_W;

  // The FIFO and the head register hold RSP_DEPTH responses together
  localparam int unsigned FIFO_DEPTH = RSP_DEPTH - 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  if (FIFO_DEPTH < 2) begin : g_check_depth
    $error("abx_feed_port: FEED_RSP_DEPTH must be at least 3");
  end

  // Request window, pipe valids, credits and the head's valid,
  // triplicated against upsets. A request shown and not taken stays shown.
  typedef struct packed {
    logic [REQ_SLOTS-1:0]   req_valid;
    logic [REQ_SLOTS-1:0]   req_last;
    logic [REQ_SLOTS-1:0]   req_pass_end;
    logic [REQ_SLOTS-1:0]   req_end;
    logic                   shown;
    logic                   shown_sel;
    logic [RSP_COUNT_W-1:0] reserved;
    logic [SPAD_RD_LAT-1:0] pipe_valid;
    logic                   head_valid;
  } ctl_t;

  ctl_t                          ctl_nxt;
  ctl_t                          ctl;
  logic                          issue;
  logic                          take;
  logic                          swap;
  logic                          sel;
  logic                          sel_valid;
  logic       [   REQ_SLOTS-1:0] kept;
  logic       [   REQ_SLOTS-1:0] kept_last;
  logic       [   REQ_SLOTS-1:0] kept_pass_end;
  logic       [   REQ_SLOTS-1:0] kept_end;
  logic                          load_slot;
  logic       [   REQ_SLOTS-1:0] load;
  logic                          next_valid_nxt;
  logic                          next_valid_r;
  bank_t                         next_bank_nxt;
  bank_t                         next_bank_r;

  // Request window, each tag with check bits and each line address
  // voted. The scratchpad's bank arbiter decides the other requesters'
  // ready from this port's address, so the address leaves through a voter
  // and a mux and not through a decoder. The control copy of the last and
  // pass end flags wins over the stored ones, because the flags move to
  // the older line when a chunk's last line passes it. The bank is a hint
  // that only picks the order, so it is not protected.
  op_t                           req_op_r       [  REQ_SLOTS];
  logic       [ REQ_CHECK_W-1:0] req_check_r    [  REQ_SLOTS];
  line_addr_t [   REQ_SLOTS-1:0] req_addr_nxt;
  line_addr_t [   REQ_SLOTS-1:0] req_addr;
  bank_t                         bank_hint_r    [  REQ_SLOTS];
  bank_t                         bank_hint_nxt  [  REQ_SLOTS];
  logic       [ REQ_CHECK_W-1:0] req_check_in;
  op_t                           tag_out;
  logic       [  OP_CHECK_W-1:0] tag_check;
  op_t                           req_op_fixed   [  REQ_SLOTS];

  // Read pipe
  op_t                           pipe_op_r      [SPAD_RD_LAT];
  logic       [  OP_CHECK_W-1:0] pipe_check_r   [SPAD_RD_LAT];
  logic                          arrive;
  op_t                           arrive_op;
  rsp_t                          arrive_rsp;
  logic                          fifo_push;
  logic                          fifo_ready;
  logic                          fifo_valid;
  logic                          fifo_pop;
  logic       [FIFO_COUNT_W-1:0] fifo_count;
  rsp_t                          fifo_rsp;

  // Head register, its tag corrected on the way in and voted
  logic                          head_load;
  rsp_t                          head_in;
  op_t                           head_op_in;
  op_t                           head_op_nxt;
  op_t                           head_op;
  logic                          head_poison_r;
  logic       [  LINE_BYTES-1:0] head_parity_r;
  line_t                         head_data_r;

  // Encode the tag as it is taken
  abx_feed_ecc_enc #(
      .WIDTH(OP_BITS)
  ) u_req_enc (
      .i_data (i_op),
      .o_check(req_check_in)
  );

  // Show the younger request first when the older one would meet the
  // other port on its bank. Only lines of one chunk trade places, so the
  // chunk still completes with its last tag in the transpose buffer.
  assign swap = i_avoid_valid && ctl.req_valid == '1 && !ctl.req_last[0] && !ctl.req_end[1] &&
      bank_hint_r[0] == i_avoid_bank && bank_hint_r[1] != i_avoid_bank;
  assign sel = ctl.shown ? ctl.shown_sel : swap;
  assign sel_valid = ctl.req_valid[sel];

  // Correct both tags on their way out, so that the choice comes after
  // the correction
  for (genvar i = 0; i < REQ_SLOTS; i++) begin : g_req_dec
    abx_feed_ecc_dec #(
        .WIDTH(OP_BITS)
    ) u_req_dec (
        .i_data (req_op_r[i]),
        .i_check(req_check_r[i]),
        .o_data (req_op_fixed[i])
    );
  end

  // End markers skip the scratchpad but keep their place in the pipe
  assign issue = sel_valid && (ctl.req_end[sel] || i_sp_ready);
  assign o_op_ready = (!ctl.req_valid[1] || issue) && (ctl.reserved < RSP_COUNT_W'(RSP_DEPTH));
  assign take = i_op_valid && o_op_ready;

  // Entries left after the issue, packed to the front, then the new one
  always_comb begin
    kept = ctl.req_valid;
    kept_last = ctl.req_last;
    kept_pass_end = ctl.req_pass_end;
    kept_end = ctl.req_end;
    if (issue && !sel) begin
      kept = {1'b0, ctl.req_valid[1]};
      kept_last = {1'b0, ctl.req_last[1]};
      kept_pass_end = {1'b0, ctl.req_pass_end[1]};
      kept_end = {1'b0, ctl.req_end[1]};
    end else if (issue) begin
      // The older line takes over the flags of the one that passed it
      kept = {1'b0, ctl.req_valid[0]};
      kept_last = {1'b0, ctl.req_last[1]};
      kept_pass_end = {1'b0, ctl.req_pass_end[1]};
      kept_end = {1'b0, ctl.req_end[0]};
    end
    load_slot = kept[0];
    load = '0;
    load[load_slot] = take;
  end

  // Step the window, the pipe and the credits
  always_comb begin
    ctl_nxt = ctl;
    ctl_nxt.req_valid = kept;
    ctl_nxt.req_last = kept_last;
    ctl_nxt.req_pass_end = kept_pass_end;
    ctl_nxt.req_end = kept_end;
    if (take) begin
      ctl_nxt.req_valid[load_slot] = 1'b1;
      ctl_nxt.req_last[load_slot] = i_op.last;
      ctl_nxt.req_pass_end[load_slot] = i_op.pass_end;
      ctl_nxt.req_end[load_slot] = i_op.kind == OP_END;
    end
    ctl_nxt.shown = sel_valid && !issue;
    ctl_nxt.shown_sel = sel;
    ctl_nxt.reserved = ctl.reserved + RSP_COUNT_W'(take) - RSP_COUNT_W'(o_rsp_valid && i_rsp_pop);
    ctl_nxt.pipe_valid = {ctl.pipe_valid[SPAD_RD_LAT-2:0], issue};
    if (head_load) begin
      ctl_nxt.head_valid = 1'b1;
    end else if (i_rsp_pop) begin
      ctl_nxt.head_valid = 1'b0;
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

  // Move the younger entry up when the older one leaves, and load the new
  // one behind what is kept
  always_ff @(posedge i_clk) begin
    if (issue && !sel) begin
      req_op_r[0]    <= req_op_r[1];
      req_check_r[0] <= req_check_r[1];
    end
    for (int i = 0; i < REQ_SLOTS; i++) begin
      if (load[i]) begin
        req_op_r[i]    <= i_op;
        req_check_r[i] <= req_check_in;
      end
    end
  end

  // Move the addresses the same way, in voted registers
  always_comb begin
    req_addr_nxt = req_addr;
    if (issue && !sel) begin
      req_addr_nxt[0] = req_addr[1];
    end
    for (int i = 0; i < REQ_SLOTS; i++) begin
      if (load[i]) begin
        req_addr_nxt[i] = i_addr;
      end
    end
  end

  abx_vote #(
      .WIDTH(REQ_SLOTS * $bits(line_addr_t))
  ) u_addr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (req_addr_nxt),
      .o_q    (req_addr)
  );

  // Move the bank hints with their requests
  always_comb begin
    bank_hint_nxt = bank_hint_r;
    if (issue && !sel) begin
      bank_hint_nxt[0] = bank_hint_r[1];
    end
    for (int i = 0; i < REQ_SLOTS; i++) begin
      if (load[i]) begin
        bank_hint_nxt[i] = bank_of(i_addr);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bank_hint_r <= bank_hint_nxt;
  end

  assign o_sp_valid = sel_valid && !ctl.req_end[sel];

  // Choose the next cycle's line ahead, from the next window and the next
  // avoid bank, and register its bank for the other feeder port. The other
  // port then never waits in a cycle for this port's choice. The choice is
  // made for both outcomes of the line shown now, so that the scratchpad's
  // ready, which follows the other requesters' addresses, only picks one.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_ahead
    logic                  issued;
    logic                  taken;
    logic                  slot;
    logic  [REQ_SLOTS-1:0] valid;
    logic                  older_last;
    logic  [REQ_SLOTS-1:0] marker;
    bank_t                 hint       [REQ_SLOTS];
    logic                  swap_ahead;
    logic                  sel_ahead;
    logic                  next_valid;
    bank_t                 next_bank;

    assign issued = outcome != 0;

    always_comb begin
      // Pack the window as the issue would
      valid      = ctl.req_valid;
      older_last = ctl.req_last[0];
      marker     = ctl.req_end;
      hint       = bank_hint_r;
      if (issued && !sel) begin
        valid      = {1'b0, ctl.req_valid[1]};
        older_last = ctl.req_last[1];
        marker     = {1'b0, ctl.req_end[1]};
        hint[0]    = bank_hint_r[1];
      end else if (issued) begin
        valid      = {1'b0, ctl.req_valid[0]};
        older_last = ctl.req_last[1];
        marker     = {1'b0, ctl.req_end[0]};
      end

      // Add the line that the generator hands over
      taken = i_op_valid && (!ctl.req_valid[1] || issued) &&
          (ctl.reserved < RSP_COUNT_W'(RSP_DEPTH));
      slot = valid[0];
      if (taken) begin
        valid[slot]  = 1'b1;
        marker[slot] = i_op.kind == OP_END;
        hint[slot]   = bank_of(i_addr);
        if (!slot) begin
          older_last = i_op.last;
        end
      end

      // Pick the line to show
      swap_ahead = i_avoid_nxt_valid && valid == '1 && !older_last && !marker[1] &&
          hint[0] == i_avoid_nxt_bank && hint[1] != i_avoid_nxt_bank;
      sel_ahead = (sel_valid && !issued) ? sel : swap_ahead;
      next_valid = valid[sel_ahead] && !marker[sel_ahead];
      next_bank = hint[sel_ahead];
    end
  end

  assign next_valid_nxt = issue ? g_ahead[1].next_valid : g_ahead[0].next_valid;
  assign next_bank_nxt  = issue ? g_ahead[1].next_bank : g_ahead[0].next_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= next_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    next_bank_r <= next_bank_nxt;
  end

  // Banks for the other feeder port
  assign o_next_valid = next_valid_r;
  assign o_next_bank = next_bank_r;
  assign o_stuck_valid = ctl.req_valid[0] && ctl.req_last[0] && !ctl.req_end[0] &&
      !(ctl.shown && ctl.shown_sel);
  assign o_stuck_bank = bank_hint_r[0];

  always_comb begin
    o_sp_req       = '0;
    o_sp_req.we    = 1'b0;
    o_sp_req.cw_en = '0;
    o_sp_req.addr  = req_addr[sel];
  end

  // Send the corrected tag with the flags of its place in the order, and
  // encode it again for the read pipe and the FIFO
  always_comb begin
    tag_out = req_op_fixed[sel];
    tag_out.last = !sel && ctl.req_last[0];
    tag_out.pass_end = !sel && ctl.req_pass_end[0];
  end

  abx_feed_ecc_enc #(
      .WIDTH(OP_BITS)
  ) u_tag_enc (
      .i_data (tag_out),
      .o_check(tag_check)
  );

  // Follow each tag through the read latency
  always_ff @(posedge i_clk) begin
    pipe_op_r[0]    <= tag_out;
    pipe_check_r[0] <= tag_check;
    for (int i = 1; i < SPAD_RD_LAT; i++) begin
      pipe_op_r[i]    <= pipe_op_r[i-1];
      pipe_check_r[i] <= pipe_check_r[i-1];
    end
  end

  abx_feed_ecc_dec #(
      .WIDTH(OP_BITS)
  ) u_arrive_dec (
      .i_data (pipe_op_r[SPAD_RD_LAT-1]),
      .i_check(pipe_check_r[SPAD_RD_LAT-1]),
      .o_data (arrive_op)
  );

  assign arrive = ctl.pipe_valid[SPAD_RD_LAT-1];

  // Add byte parity to the line and keep the raw tag with its check bits
  always_comb begin
    arrive_rsp.op       = pipe_op_r[SPAD_RD_LAT-1];
    arrive_rsp.op_check = pipe_check_r[SPAD_RD_LAT-1];
    arrive_rsp.poison   = 1'b0;
    arrive_rsp.data     = '0;
    if (arrive_op.kind != OP_END) begin
      arrive_rsp.poison = i_sp_rsp.poison;
      arrive_rsp.data   = i_sp_rsp.rdata;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      arrive_rsp.parity[b] = ^arrive_rsp.data[8*b+:8];
    end
  end

  // The scratchpad counts corrected reads itself, and only the kind of a
  // tag matters before the FIFO
  logic unused;
  assign unused = ^{i_sp_rsp.corrected, arrive_op};

  // Hold responses behind the head; an arrival goes straight to a free
  // head when nothing waits
  assign head_load = (fifo_valid || arrive) && (!ctl.head_valid || i_rsp_pop);
  assign fifo_pop = fifo_valid && (!ctl.head_valid || i_rsp_pop);
  assign fifo_push = arrive && (fifo_valid || (ctl.head_valid && !i_rsp_pop));

  abx_vote_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (arrive_rsp),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_rsp),
      .o_count(fifo_count)
  );

  // Correct the tag before the head register, so that the transpose buffer
  // decides from registers alone
  assign head_in = fifo_valid ? fifo_rsp : arrive_rsp;

  abx_feed_ecc_dec #(
      .WIDTH(OP_BITS)
  ) u_head_dec (
      .i_data (head_in.op),
      .i_check(head_in.op_check),
      .o_data (head_op_in)
  );

  assign head_op_nxt = head_load ? head_op_in : head_op;

  abx_vote #(
      .WIDTH(OP_BITS)
  ) u_head_op (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (head_op_nxt),
      .o_q    (head_op)
  );

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_poison_r <= head_in.poison;
      head_parity_r <= head_in.parity;
      head_data_r   <= head_in.data;
    end
  end

  // The tag was corrected, so its check bits end here
  assign o_rsp_valid = ctl.head_valid;

  always_comb begin
    o_rsp        = '0;
    o_rsp.op     = head_op;
    o_rsp.poison = head_poison_r;
    o_rsp.parity = head_parity_r;
    o_rsp.data   = head_data_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The line chosen ahead is the one the stepped window shows
  logic check_swap;
  logic check_sel;
  assign check_swap = i_avoid_nxt_valid && ctl_nxt.req_valid == '1 && !ctl_nxt.req_last[0] &&
      !ctl_nxt.req_end[1] && bank_hint_nxt[0] == i_avoid_nxt_bank &&
      bank_hint_nxt[1] != i_avoid_nxt_bank;
  assign check_sel = ctl_nxt.shown ? ctl_nxt.shown_sel : check_swap;
  assert property (next_valid_nxt == (ctl_nxt.req_valid[check_sel] && !ctl_nxt.req_end[check_sel]));
  assert property (next_valid_nxt |-> next_bank_nxt == bank_hint_nxt[check_sel]);

  // Scratchpad request held until accepted
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  // The window fills from the front, and a chunk's last line is never passed
  assert property (ctl.req_valid[1] |-> ctl.req_valid[0]);
  assert property (issue && sel |-> ctl.req_valid[0] && !ctl.req_last[0] && !ctl.req_end[1]);
  // The stored flags agree with the control copy until a line is passed
  assert property (ctl.req_valid[0] && !ctl.req_last[0] |-> !req_op_fixed[0].last);
  // Reads answer exactly SPAD_RD_LAT cycles after acceptance
  assert property (i_sp_rsp_valid == (arrive && arrive_op.kind != OP_END));
  // Credits keep the FIFO from overflowing
  assert property (fifo_push |-> fifo_ready);
  assert property (ctl.reserved <= RSP_COUNT_W'(RSP_DEPTH));
  assert property (RSP_COUNT_W'(fifo_count) + RSP_COUNT_W'(ctl.head_valid) <= ctl.reserved);
  // Responses leave in arrival order, the FIFO before a new arrival
  assert property (fifo_valid |-> ctl.head_valid);
  // The head holds until it is taken
  assert property (o_rsp_valid && !i_rsp_pop |=> o_rsp_valid && $stable(o_rsp));
  // The registered hint is the line shown, given the avoid bank it was chosen for
  assert property (i_avoid_valid == $past(
      i_avoid_nxt_valid
  ) && i_avoid_bank == $past(
      i_avoid_nxt_bank
  ) && $past(
      i_rst_n
  ) |-> o_next_valid == o_sp_valid && (!o_sp_valid || o_next_bank == bank_hint_r[sel]));
`endif

endmodule
