// Accumulator lane stash

module abx_acc_stash #(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned SLOT_W  = 1,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  // The slot of an entry is kept three times and voted where it leaves, because a wrong
  // slot would charge the value's in-flight count to another pass and leave its own waiting.
  // The data carries the lane's parity and is checked after the stash.
  abx_vote_fifo #(
      .WIDTH     (SLOT_W + WIDTH),
      .DEPTH     (int'(DEPTH)),
      .VOTE_W    (int'(SLOT_W)),
      .HOLD_CHECK(1'b0)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data ({i_slot, i_data}),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data ({o_slot, o_data}),
      .o_count(o_count)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The head holds its slot while it waits. Its data is left out, because tests upset a
  // waiting entry on purpose and the lane's parity check answers for it.
  assert property (o_valid && !i_ready |=> o_valid && $stable(o_slot));
`endif

endmodule
