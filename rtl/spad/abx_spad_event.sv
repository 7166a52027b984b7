// ECC event pulser

// Several codewords can report in one cycle but the counter input takes one
// pulse a cycle, so events wait in a backlog that drains one per cycle. The
// backlog saturates at 65,535, far beyond any real error rate.
module abx_spad_event #(
    parameter int unsigned EVENTS = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [EVENTS-1:0] i_event,
    output logic              o_pulse
);

  localparam int unsigned COUNT_W = $clog2(EVENTS + 1);
  localparam int unsigned BACKLOG_W = 16;
  localparam int unsigned SUM_W = BACKLOG_W + 1;

  logic [  COUNT_W-1:0] count;
  logic [  COUNT_W-1:0] count_r;
  logic [BACKLOG_W-1:0] backlog_r;
  logic [    SUM_W-1:0] backlog_sum;
  logic                 drain;

  // Count this cycle's events
  always_comb begin
    count = '0;
    for (int unsigned i = 0; i < EVENTS; i++) begin
      count = count + COUNT_W'(i_event[i]);
    end
  end

  // Add them to the backlog and drain one
  assign drain = backlog_r != '0;
  assign backlog_sum = SUM_W'(backlog_r) + SUM_W'(count_r) - SUM_W'(drain);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      backlog_r <= '0;
    end else begin
      count_r   <= count;
      backlog_r <= backlog_sum[BACKLOG_W] ? '1 : backlog_sum[BACKLOG_W-1:0];
    end
  end

  assign o_pulse = drain;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Lose no event below saturation
  assert property (backlog_r != '1 |=> backlog_r == '1 || int'(backlog_r) == $past(
      int'(backlog_r) + int'(count_r) - int'(drain)
  ));
`endif

endmodule : abx_spad_event
