// Error log FIFO

module abx_csr_log
  import abx_cfg_pkg::*;
  import abx_pkg::*;
#(
    parameter int DEPTH  = 16,
    parameter int INPUTS = 2,
    parameter int DROP_W = $clog2(INPUTS + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic     [INPUTS-1:0] i_valid,
    input  err_log_t [INPUTS-1:0] i_entry,
    input  logic                  i_pop,
    output logic                  o_valid,
    output err_log_t              o_entry,
    output logic     [DROP_W-1:0] o_drop
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SUM_W = $clog2(DEPTH + INPUTS + 1);
  localparam logic [SUM_W-1:0] FULL = SUM_W'(DEPTH);

  err_log_t mem[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [INPUTS-1:0] take;
  logic [INPUTS-1:0][PTR_W-1:0] slot;
  logic [SUM_W-1:0] taken;
  logic [DROP_W-1:0] dropped;
  logic pop;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_check
    $error("abx_csr_log needs a power-of-two DEPTH");
  end

  // Place events in input order while there is room. Room is counted before a pop of the
  // same cycle, so an event that meets a pop on a full log is dropped.
  always_comb begin
    taken   = '0;
    dropped = '0;
    for (int i = 0; i < INPUTS; i++) begin
      slot[i] = write_ptr_r + PTR_W'(taken);
      take[i] = i_valid[i] && SUM_W'(count_r) + taken < FULL;
      taken   = taken + SUM_W'(take[i]);
      dropped = dropped + DROP_W'(i_valid[i] && !take[i]);
    end
  end

  assign pop = i_pop && count_r != '0;
  assign o_drop = dropped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(taken);
      read_ptr_r <= read_ptr_r + PTR_W'(pop);
      count_r <= COUNT_W'(SUM_W'(count_r) + taken - SUM_W'(pop));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < INPUTS; i++) begin
      if (take[i]) begin
        mem[slot[i]] <= i_entry[i];
      end
    end
  end

  // Show the oldest entry, or zero when empty
  assign o_valid = count_r != '0;
  assign o_entry = o_valid ? mem[read_ptr_r] : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (count_r <= COUNT_W'(DEPTH));
  assert property (o_valid && !pop |=> o_valid && $stable(o_entry));
  // Every event is either placed or counted as dropped
  assert property (SUM_W'($countones(i_valid)) == taken + SUM_W'(dropped));
  // A full log takes nothing, even beside a pop
  assert property (count_r == COUNT_W'(DEPTH) |-> taken == '0);

  // Mark the slots that hold an entry not yet popped
  logic [DEPTH-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int i = 0; i < INPUTS; i++) begin
        if (take[i]) begin
          live_r[slot[i]] <= 1'b1;
        end
      end
      if (pop) begin
        live_r[read_ptr_r] <= 1'b0;
      end
    end
  end

  // A popped entry is never shown again, and a placed one never overwrites a live one
  assert property (o_valid |-> live_r[read_ptr_r]);
  assert property ($countones(live_r) == int'(count_r));
  for (genvar i = 0; i < INPUTS; i++) begin : g_place_check
    assert property (take[i] |-> !live_r[slot[i]]);
  end
`endif

endmodule : abx_csr_log
