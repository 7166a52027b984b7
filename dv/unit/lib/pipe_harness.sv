// Delay line harness

module pipe_harness #(
    parameter int WIDTH  = 12,
    parameter int STAGES = 1,
    parameter int SEED   = 1
) (
    input  logic clk,
    output logic done
);

  localparam int SLOTS = (STAGES == 0) ? 1 : STAGES;

  logic rst_n;
  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic [WIDTH-1:0] out_data;

  // Model stage s holds what the DUT shows after s + 1 edges
  bit model_valid[SLOTS];
  logic [WIDTH-1:0] model_data[SLOTS];
  string name;
  int errors;
  int outputs;

  abx_pipe #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %0t: %s", name, $time, message);
    end
  endfunction

  task automatic compare(input bit valid, input logic [WIDTH-1:0] data);
    if (out_valid != valid) begin
      fail($sformatf("valid %0b, expected %0b", out_valid, valid));
    end else if (valid && out_data !== data) begin
      fail($sformatf("data %h, expected %h", out_data, data));
    end
    if (valid) begin
      outputs++;
    end
  endtask

  // Compare the output, then shift the model
  task automatic check_edge();
    if (STAGES == 0) begin
      compare(in_valid, in_data);
      return;
    end
    compare(model_valid[STAGES-1], model_data[STAGES-1]);
    for (int stage = STAGES - 1; stage > 0; stage--) begin
      model_valid[stage] = rst_n && model_valid[stage-1];
      model_data[stage]  = model_data[stage-1];
    end
    model_valid[0] = rst_n && in_valid;
    model_data[0]  = in_data;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n || STAGES == 0) begin
        check_edge();
      end else begin
        if (out_valid) begin
          fail("valid while in reset");
        end
        for (int stage = 0; stage < SLOTS; stage++) begin
          model_valid[stage] = 1'b0;
        end
      end
    end
  end

  task automatic run(input int cycles, input int valid_pct);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = ($urandom_range(99) < valid_pct);
      in_data  = WIDTH'($urandom());
    end
  endtask

  initial begin
    name = $sformatf("abx_pipe STAGES=%0d", STAGES);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    outputs = 0;
    rst_n = 1'b0;
    in_valid = 1'b1;
    in_data = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: random traffic", name);
    run(1000, 50);
    run(200, 100);

    $display("%s: reset in mid-traffic", name);
    for (int i = 0; i < 20; i++) begin
      run($urandom_range(8, 1), 80);
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      in_valid = 1'b1;
      in_data = WIDTH'($urandom());
    end
    run(200, 50);

    if (errors == 0) begin
      $display("PASS %s (%0d outputs)", name, outputs);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : pipe_harness
