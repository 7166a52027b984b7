// Feeder scratchpad port

module abx_feed_port
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
  import abx_secded_pkg::*;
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

    // Responses in request order
    output logic o_rsp_valid,
    input  logic i_rsp_pop,
    output rsp_t o_rsp
);

  localparam int unsigned OP_BITS = $bits(op_t);
  localparam int unsigned REQ_BITS = OP_BITS + $bits(line_addr_t);
  localparam int unsigned REQ_CHECK_W = ((REQ_BITS + DATA_W - 1) / DATA_W) * CHECK_W;

  // Request control, pipe valids and credits, triplicated against upsets
  typedef struct packed {
    logic                   req_valid;
    logic [RSP_COUNT_W-1:0] reserved;
    logic [SPAD_RD_LAT-1:0] pipe_valid;
  } ctl_t;

  ctl_t                         ctl_nxt;
  ctl_t                         ctl;
  logic                         issue;
  logic                         take;

  // Request register, with check bits over the whole request and over the
  // tag alone, which travels on through the read pipe and the FIFO
  op_t                          req_op_r;
  line_addr_t                   req_addr_r;
  logic       [ REQ_CHECK_W-1:0] req_check_r;
  logic       [  OP_CHECK_W-1:0] op_check_r;
  logic       [ REQ_CHECK_W-1:0] req_check_in;
  logic       [  OP_CHECK_W-1:0] op_check_in;
  op_t                          req_op;
  line_addr_t                   req_addr;

  // Read pipe
  op_t                          pipe_op_r   [SPAD_RD_LAT];
  logic       [  OP_CHECK_W-1:0] pipe_check_r[SPAD_RD_LAT];
  logic                         arrive;
  op_t                          arrive_op;
  rsp_t                         arrive_rsp;
  logic                         fifo_ready;
  logic       [RSP_COUNT_W-1:0] fifo_count;
  rsp_t                         head_rsp;
  op_t                          head_op;

  // Encode the request as it is taken
  abx_feed_ecc_enc #(
      .WIDTH(REQ_BITS)
  ) u_req_enc (
      .i_data ({i_op, i_addr}),
      .o_check(req_check_in)
  );

  abx_feed_ecc_enc #(
      .WIDTH(OP_BITS)
  ) u_op_enc (
      .i_data (i_op),
      .o_check(op_check_in)
  );

  // Correct the request on its way out
  abx_feed_ecc_dec #(
      .WIDTH(REQ_BITS)
  ) u_req_dec (
      .i_data ({req_op_r, req_addr_r}),
      .i_check(req_check_r),
      .o_data ({req_op, req_addr})
  );

  // End markers skip the scratchpad but keep their place in the pipe
  assign issue = ctl.req_valid && (req_op.kind == OP_END || i_sp_ready);
  assign o_op_ready = (!ctl.req_valid || issue) && (ctl.reserved < RSP_COUNT_W'(RSP_DEPTH));
  assign take = i_op_valid && o_op_ready;

  // Step the request, the pipe and the credits
  always_comb begin
    ctl_nxt = ctl;
    if (take) begin
      ctl_nxt.req_valid = 1'b1;
    end else if (issue) begin
      ctl_nxt.req_valid = 1'b0;
    end
    ctl_nxt.reserved = ctl.reserved + RSP_COUNT_W'(take) - RSP_COUNT_W'(o_rsp_valid && i_rsp_pop);
    ctl_nxt.pipe_valid = {ctl.pipe_valid[SPAD_RD_LAT-2:0], issue};
  end

  abx_vote #(
      .WIDTH($bits(ctl_t))
  ) u_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ctl_nxt),
      .o_q    (ctl)
  );

  always_ff @(posedge i_clk) begin
    if (take) begin
      req_op_r    <= i_op;
      req_addr_r  <= i_addr;
      req_check_r <= req_check_in;
      op_check_r  <= op_check_in;
    end
  end

  assign o_sp_valid = ctl.req_valid && req_op.kind != OP_END;

  always_comb begin
    o_sp_req       = '0;
    o_sp_req.we    = 1'b0;
    o_sp_req.cw_en = '0;
    o_sp_req.addr  = req_addr;
  end

  // Follow each tag through the read latency
  always_ff @(posedge i_clk) begin
    pipe_op_r[0]    <= req_op_r;
    pipe_check_r[0] <= op_check_r;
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

  assign arrive    = ctl.pipe_valid[SPAD_RD_LAT-1];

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
  assign unused = ^{i_sp_rsp.corrected, req_op, arrive_op};

  abx_feed_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arrive),
      .o_ready(fifo_ready),
      .i_data (arrive_rsp),
      .o_valid(o_rsp_valid),
      .i_ready(i_rsp_pop),
      .o_data (head_rsp),
      .o_count(fifo_count)
  );

  // Correct the tag at the head
  abx_feed_ecc_dec #(
      .WIDTH(OP_BITS)
  ) u_head_dec (
      .i_data (head_rsp.op),
      .i_check(head_rsp.op_check),
      .o_data (head_op)
  );

  always_comb begin
    o_rsp    = head_rsp;
    o_rsp.op = head_op;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Scratchpad request held until accepted
  assert property (o_sp_valid && !i_sp_ready |=> o_sp_valid && $stable(o_sp_req));
  // Reads answer exactly SPAD_RD_LAT cycles after acceptance
  assert property (i_sp_rsp_valid == (arrive && arrive_op.kind != OP_END));
  // Credits keep the FIFO from overflowing
  assert property (arrive |-> fifo_ready);
  assert property (ctl.reserved <= RSP_COUNT_W'(RSP_DEPTH));
  assert property (fifo_count <= ctl.reserved);
`endif

endmodule
