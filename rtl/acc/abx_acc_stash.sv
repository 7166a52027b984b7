// Accumulator lane stash

module abx_acc_stash #(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned SLOT_W  = 1,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [ SLOT_W-1:0] i_slot,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [ SLOT_W-1:0] o_slot,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic               valid;
    logic               ready;
  } fill_t;

  // The slot of an entry is kept three times and voted where it leaves, because a wrong
  // slot would charge the value's in-flight count to another pass and leave its own waiting.
  // The data carries the lane's parity and is checked after the stash.
  (* keep *) logic [2:0][SLOT_W-1:0] slot_r[DEPTH];
  logic [WIDTH-1:0] data_r[DEPTH];

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] read_ptr_nxt;
  fill_t fill;
  fill_t fill_nxt;
  logic push;
  logic pop;

  if (DEPTH < 2) begin : g_check
    $error("abx_acc_stash needs DEPTH >= 2");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse transfers in reset, also before the first reset edge
  assign o_ready = fill.ready && i_rst_n;
  assign o_valid = fill.valid && i_rst_n;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Step the pointers and the occupancy
  always_comb begin
    write_ptr_nxt  = push ? next_ptr(write_ptr) : write_ptr;
    read_ptr_nxt   = pop ? next_ptr(read_ptr) : read_ptr;
    fill_nxt.count = fill.count;
    if (push && !pop) begin
      fill_nxt.count = fill.count + 1'b1;
    end else if (pop && !push) begin
      fill_nxt.count = fill.count - 1'b1;
    end
    fill_nxt.valid = fill_nxt.count != '0;
    fill_nxt.ready = fill_nxt.count != FULL_COUNT;
  end

  // Vote the pointers and the occupancy, since one upset there loses or repeats entries
  abx_vote #(
      .WIDTH(PTR_W)
  ) u_write_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (write_ptr_nxt),
      .o_q    (write_ptr)
  );

  abx_vote #(
      .WIDTH(PTR_W)
  ) u_read_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (read_ptr_nxt),
      .o_q    (read_ptr)
  );

  abx_vote #(
      .WIDTH($bits(fill_t))
  ) u_fill (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (fill_nxt),
      .o_q    (fill)
  );

  // Write storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      slot_r[write_ptr] <= {3{i_slot}};
      data_r[write_ptr] <= i_data;
    end
  end

  // Read the head entry and vote its slot
  logic [2:0][SLOT_W-1:0] head_slot;

  assign head_slot = slot_r[read_ptr];
  assign o_slot = (head_slot[0] & head_slot[1]) | (head_slot[1] & head_slot[2]) |
      (head_slot[0] & head_slot[2]);
  assign o_data = data_r[read_ptr];
  assign o_count = fill.count;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The head holds its slot while it waits. Its data is left out, because tests upset a
  // waiting entry on purpose and the lane's parity check answers for it.
  assert property (o_valid && !i_ready |=> o_valid && $stable(o_slot));
  assert property (push |-> fill.count < FULL_COUNT);
  assert property (pop |-> fill.count != '0);
  assert property (o_valid == (fill.count != '0));
  assert property (o_ready |-> fill.count != FULL_COUNT);
`endif

endmodule
