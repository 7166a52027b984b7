// Show-ahead FIFO

module abx_fifo #(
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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic valid_r;
  logic ready_r;
  logic push;
  logic pop;

  if (DEPTH < 2) begin : g_check
    $error("abx_fifo needs DEPTH >= 2");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse transfers in reset, also before the first reset edge
  assign o_ready = ready_r && i_rst_n;
  assign o_valid = valid_r && i_rst_n;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Update occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Register flags so o_ready never depends on i_ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_r <= next_ptr(write_ptr_r);
      end
      if (pop) begin
        read_ptr_r <= next_ptr(read_ptr_r);
      end
      count_r <= count_nxt;
      valid_r <= count_nxt != '0;
      ready_r <= count_nxt != FULL_COUNT;
    end
  end

  // Write storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[write_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem[read_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  assert property (push |-> count_r < FULL_COUNT);
  assert property (pop |-> count_r != '0);
  assert property (o_valid == (count_r != '0));
`endif

endmodule : abx_fifo
