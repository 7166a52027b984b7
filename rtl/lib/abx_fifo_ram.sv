// Show-ahead FIFO in RAM

// Entries wait in abx_ram_1r1w and are read ahead into a three-entry flop
// FIFO, so the RAM read enable never depends on i_ready. o_valid can trail
// o_count by one cycle when a push lands in the RAM behind an in-flight read.
module abx_fifo_ram #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 16,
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

  localparam int PREFETCH_DEPTH = 3;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int CLAIM_W = PREFETCH_COUNT_W + 1;
  localparam logic [CLAIM_W-1:0] PREFETCH_LIMIT = CLAIM_W'(PREFETCH_DEPTH);

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic ready_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic in_flight_r;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_rdata;
  logic prefetch_push;
  logic prefetch_ready;
  logic [WIDTH-1:0] prefetch_data;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic [CLAIM_W-1:0] prefetch_claimed;

  if (DEPTH < 2) begin : g_check
    $error("abx_fifo_ram needs DEPTH >= 2");
  end

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // Refuse transfers in reset, also before the first reset edge
  assign o_ready = ready_r && i_rst_n;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Steer a push past the RAM when nothing older is in it
  assign bypass = push && stored_r == '0 && !in_flight_r && prefetch_ready;
  assign ram_write = push && !bypass;

  // Read ahead while the flop FIFO has room for the read in flight
  assign prefetch_claimed = CLAIM_W'(prefetch_count) + CLAIM_W'(in_flight_r);
  assign ram_read = i_rst_n && stored_r != '0 && prefetch_claimed < PREFETCH_LIMIT;

  // Update occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_comb begin
    stored_nxt = stored_r;
    if (ram_write && !ram_read) begin
      stored_nxt = stored_r + 1'b1;
    end else if (ram_read && !ram_write) begin
      stored_nxt = stored_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ready_r <= 1'b0;
      stored_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      in_flight_r <= 1'b0;
    end else begin
      count_r  <= count_nxt;
      ready_r  <= count_nxt != FULL_COUNT;
      stored_r <= stored_nxt;
      if (ram_write) begin
        write_ptr_r <= next_ptr(write_ptr_r);
      end
      if (ram_read) begin
        read_ptr_r <= next_ptr(read_ptr_r);
      end
      in_flight_r <= ram_read;
    end
  end

  abx_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // Fill the flop FIFO from the read pipe or the bypass
  assign prefetch_push = in_flight_r || bypass;
  assign prefetch_data = in_flight_r ? ram_rdata : i_data;

  abx_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prefetch_push),
      .o_ready(prefetch_ready),
      .i_data (prefetch_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(prefetch_count)
  );

  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  assert property (push |-> count_r < FULL_COUNT);
  assert property (pop |-> count_r != '0);
  assert property (prefetch_push |-> prefetch_ready);
  assert property (!(in_flight_r && bypass));
  assert property (ram_read && ram_write |-> read_ptr_r != write_ptr_r);
  assert property (int'(count_r) == int'(stored_r) + int'(in_flight_r) + int'(prefetch_count));
`endif

endmodule : abx_fifo_ram
