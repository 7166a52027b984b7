// Error log FIFO

module abx_csr_log
  import abx_cfg_pkg::*;
  import abx_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_own_valid,
    input  err_log_t       i_own,
    input  logic           i_up_valid,
    input  err_log_t       i_up,
    input  logic           i_pop,
    output logic           o_valid,
    output err_log_t       o_entry,
    output logic     [1:0] o_drop
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  err_log_t mem[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic take_own;
  logic take_up;
  logic pop;
  logic [PTR_W-1:0] up_ptr;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_check
    $error("abx_csr_log needs a power-of-two DEPTH");
  end

  // Room is counted before a pop of the same cycle, so an event on a full log is dropped
  assign take_own = i_own_valid && count_r != FULL;
  assign take_up = i_up_valid && (count_r + COUNT_W'(take_own)) != FULL;
  assign pop = i_pop && count_r != '0;
  assign up_ptr = write_ptr_r + PTR_W'(take_own);
  assign o_drop = 2'(i_own_valid && !take_own) + 2'(i_up_valid && !take_up);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(take_own) + PTR_W'(take_up);
      read_ptr_r <= read_ptr_r + PTR_W'(pop);
      count_r <= count_r + COUNT_W'(take_own) + COUNT_W'(take_up) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_own) begin
      mem[write_ptr_r] <= i_own;
    end
    if (take_up) begin
      mem[up_ptr] <= i_up;
    end
  end

  // Show the oldest entry, or zero when empty
  assign o_valid = count_r != '0;
  assign o_entry = o_valid ? mem[read_ptr_r] : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (count_r <= FULL);
  assert property (o_valid && !pop |=> o_valid && $stable(o_entry));
  assert property (take_own && take_up |-> up_ptr != write_ptr_r);
`endif

endmodule : abx_csr_log
