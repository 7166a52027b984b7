// FIFO with voted pointers

module abx_vote_fifo #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 2,
    parameter  int VOTE_W     = 0,
    parameter  bit HOLD_CHECK = 1'b1,
    localparam int COUNT_W    = $clog2(DEPTH + 1),
    localparam int PTR_W      = $clog2(DEPTH)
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

  localparam int PLAIN_W = WIDTH - VOTE_W;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // The flags are kept beside the count, so that the handshake comes straight from flops
  typedef struct packed {
    logic [PTR_W-1:0]   write_ptr;
    logic [PTR_W-1:0]   read_ptr;
    logic [COUNT_W-1:0] count;
    logic               valid;
    logic               ready;
  } ctl_t;

  logic [PLAIN_W-1:0] mem     [DEPTH];
  ctl_t               ctl_nxt;
  ctl_t               ctl;
  logic               push;
  logic               pop;

  if (DEPTH < 2) begin : g_check_depth
    $error("abx_vote_fifo needs DEPTH >= 2");
  end
  if (VOTE_W < 0 || VOTE_W >= WIDTH) begin : g_check_vote
    $error("abx_vote_fifo needs VOTE_W from 0 to WIDTH - 1");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse transfers in reset, also before the first reset edge
  assign o_ready = i_rst_n && ctl.ready;
  assign o_valid = i_rst_n && ctl.valid;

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
    ctl_nxt.valid = ctl_nxt.count != '0;
    ctl_nxt.ready = ctl_nxt.count != FULL_COUNT;
  end

  // Vote pointers and occupancy, since one upset there loses or repeats entries. Reset
  // leaves the FIFO empty and ready.
  abx_vote #(
      .WIDTH($bits(ctl_t)),
      .RESET($bits(ctl_t)'(1))
  ) u_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (ctl_nxt),
      .o_q    (ctl)
  );

  // Write storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[ctl.write_ptr] <= i_data[PLAIN_W-1:0];
    end
  end

  assign o_data[PLAIN_W-1:0] = mem[ctl.read_ptr];
  assign o_count = ctl.count;

  // Keep the top VOTE_W bits of an entry three times and vote them where they leave
  if (VOTE_W > 0) begin : g_vote
    (* keep *)logic [2:0][VOTE_W-1:0] vote_mem[DEPTH];
    logic [2:0][VOTE_W-1:0] head;

    always_ff @(posedge i_clk) begin
      if (push) begin
        vote_mem[ctl.write_ptr] <= {3{i_data[WIDTH-1-:VOTE_W]}};
      end
    end

    assign head = vote_mem[ctl.read_ptr];
    assign o_data[WIDTH-1-:VOTE_W] = (head[0] & head[1]) | (head[1] & head[2]) |
        (head[0] & head[2]);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A waiting head holds. A user that upsets stored data on purpose turns HOLD_CHECK off
  // and checks the voted bits itself.
  if (HOLD_CHECK) begin : g_assert_hold
    assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  end
  assert property (o_valid && !i_ready |=> o_valid);
  assert property (push |-> ctl.count < FULL_COUNT);
  assert property (pop |-> ctl.count != '0);
  assert property (ctl.valid == (ctl.count != '0));
  assert property (ctl.ready == (ctl.count != FULL_COUNT));
  if (DEPTH == (1 << PTR_W)) begin : g_assert_ptr
    assert property (ctl.write_ptr == ctl.read_ptr + PTR_W'(ctl.count));
  end
`endif

endmodule
