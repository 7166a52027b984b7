// Feeder scratchpad port

module abx_feed_port
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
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

  // Request register
  logic                         req_valid_r;
  op_t                          req_op_r;
  line_addr_t                   req_addr_r;
  logic                         issue;
  logic                         take;

  // Credits cover the request register, the read pipe and the FIFO
  logic       [RSP_COUNT_W-1:0] reserved_r;

  // Read pipe
  logic                         pipe_valid_r[SPAD_RD_LAT];
  op_t                          pipe_op_r   [SPAD_RD_LAT];
  logic                         arrive;
  op_t                          arrive_op;
  rsp_t                         arrive_rsp;
  logic                         fifo_ready;
  logic       [RSP_COUNT_W-1:0] fifo_count;

  // End markers skip the scratchpad but keep their place in the pipe
  assign issue = req_valid_r && (req_op_r.kind == OP_END || i_sp_ready);
  assign o_op_ready = (!req_valid_r || issue) && (reserved_r < RSP_COUNT_W'(RSP_DEPTH));
  assign take = i_op_valid && o_op_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (take) begin
      req_valid_r <= 1'b1;
    end else if (issue) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      req_op_r   <= i_op;
      req_addr_r <= i_addr;
    end
  end

  assign o_sp_valid = req_valid_r && req_op_r.kind != OP_END;

  always_comb begin
    o_sp_req       = '0;
    o_sp_req.we    = 1'b0;
    o_sp_req.cw_en = '0;
    o_sp_req.addr  = req_addr_r;
  end

  // Count reserved response places
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + RSP_COUNT_W'(take) - RSP_COUNT_W'(o_rsp_valid && i_rsp_pop);
    end
  end

  // Follow each request through the read latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '{default: 1'b0};
    end else begin
      pipe_valid_r[0] <= issue;
      for (int i = 1; i < SPAD_RD_LAT; i++) begin
        pipe_valid_r[i] <= pipe_valid_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_op_r[0] <= req_op_r;
    for (int i = 1; i < SPAD_RD_LAT; i++) begin
      pipe_op_r[i] <= pipe_op_r[i-1];
    end
  end

  assign arrive    = pipe_valid_r[SPAD_RD_LAT-1];
  assign arrive_op = pipe_op_r[SPAD_RD_LAT-1];

  // Add byte parity to the line
  always_comb begin
    arrive_rsp.op     = arrive_op;
    arrive_rsp.poison = 1'b0;
    arrive_rsp.data   = '0;
    if (arrive_op.kind != OP_END) begin
      arrive_rsp.poison = i_sp_rsp.poison;
      arrive_rsp.data   = i_sp_rsp.rdata;
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      arrive_rsp.parity[b] = ^arrive_rsp.data[8*b+:8];
    end
  end

  // The scratchpad counts corrected reads itself
  logic unused;
  assign unused = i_sp_rsp.corrected;

  abx_fifo #(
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
      .o_data (o_rsp),
      .o_count(fifo_count)
  );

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
  assert property (reserved_r <= RSP_COUNT_W'(RSP_DEPTH));
  assert property (fifo_count <= reserved_r);
`endif

endmodule
