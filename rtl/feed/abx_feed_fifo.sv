// Feeder response FIFO with voted pointers

module abx_feed_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  typedef struct packed {
    logic [PTR_W-1:0]   write_ptr;
    logic [PTR_W-1:0]   read_ptr;
    logic [COUNT_W-1:0] count;
  } ctl_t;

  logic [WIDTH-1:0] mem[DEPTH];
  ctl_t             ctl_nxt;
  ctl_t             ctl;
  logic             push;
  logic             pop;

  if (DEPTH < 2) begin : g_check
    $error("abx_feed_fifo needs DEPTH >= 2");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse transfers in reset
  assign o_ready = i_rst_n && ctl.count != FULL_COUNT;
  assign o_valid = i_rst_n && ctl.count != '0;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Step pointers and occupancy
  always_comb begin
    ctl_nxt = ctl;
    if (push) begin
      ctl_nxt.write_ptr = next_ptr(ctl.write_ptr);
    end
    if (pop) begin
      ctl_nxt.read_ptr = next_ptr(ctl.read_ptr);
    end
    if (push && !pop) begin
      ctl_nxt.count = ctl.count + 1'b1;
    end else if (pop && !push) begin
      ctl_nxt.count = ctl.count - 1'b1;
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

  // Write storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[ctl.write_ptr] <= i_data;
    end
  end

  assign o_data  = mem[ctl.read_ptr];
  assign o_count = ctl.count;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  assert property (push |-> ctl.count < FULL_COUNT);
  assert property (pop |-> ctl.count != '0);
  if (DEPTH == (1 << PTR_W)) begin : g_assert_ptr
    assert property (ctl.write_ptr == ctl.read_ptr + PTR_W'(ctl.count));
  end
`endif

endmodule
