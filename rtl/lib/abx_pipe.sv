// Delay line with valid

module abx_pipe #(
    parameter int WIDTH  = 8,
    parameter int STAGES = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  if (STAGES < 0) begin : g_check
    $error("abx_pipe needs STAGES >= 0");
  end

  if (STAGES == 0) begin : g_wire
    assign o_valid = i_valid;
    assign o_data  = i_data;

    // The clock and reset are unused without stages
    logic unused;
    assign unused = i_clk ^ i_rst_n;
  end else begin : g_stages
    logic valid_r[STAGES];
    logic [WIDTH-1:0] data_r[STAGES];

    for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
      logic stage_valid;
      logic [WIDTH-1:0] stage_data;

      if (stage == 0) begin : g_first
        assign stage_valid = i_valid;
        assign stage_data  = i_data;
      end else begin : g_next
        assign stage_valid = valid_r[stage-1];
        assign stage_data  = data_r[stage-1];
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[stage] <= 1'b0;
        end else begin
          valid_r[stage] <= stage_valid;
        end
      end

      // Load data only with valid
      always_ff @(posedge i_clk) begin
        if (stage_valid) begin
          data_r[stage] <= stage_data;
        end
      end
    end

    // Hide stale valid bits before the first reset edge
    assign o_valid = valid_r[STAGES-1] && i_rst_n;
    assign o_data  = data_r[STAGES-1];

  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  if (STAGES > 0) begin : g_delay_check
    assert property (i_valid |-> ##STAGES o_valid);
    assert property (i_valid |-> ##STAGES o_data == $past(i_data, STAGES));
    assert property (!i_valid |-> ##STAGES !o_valid);
  end
`endif

endmodule : abx_pipe
