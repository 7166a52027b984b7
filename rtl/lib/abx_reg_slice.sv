// Full-throughput register slice

module abx_reg_slice #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic valid_r;
  logic valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic ready_r;
  logic push;
  logic output_free;

  // Refuse transfers in reset, also before the first reset edge
  assign o_ready = ready_r && i_rst_n;
  assign o_valid = valid_r && i_rst_n;

  assign push = i_valid && o_ready;
  assign output_free = !valid_r || i_ready;

  // Refill the output stage from the skid entry first
  always_comb begin
    valid_nxt = valid_r;
    skid_valid_nxt = skid_valid_r;
    if (output_free) begin
      valid_nxt = skid_valid_r || push;
      skid_valid_nxt = 1'b0;
    end else if (push) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      ready_r <= !skid_valid_nxt;
    end
  end

  // Capture data, the skid entry whenever it is empty
  always_ff @(posedge i_clk) begin
    if (output_free && (skid_valid_r || i_valid)) begin
      data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (!skid_valid_r) begin
      skid_data_r <= i_data;
    end
  end

  assign o_data = data_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (o_valid && !i_ready |=> o_valid && $stable(o_data));
  assert property (skid_valid_r |-> valid_r);
  assert property (push |-> !skid_valid_r);
`endif

endmodule : abx_reg_slice
