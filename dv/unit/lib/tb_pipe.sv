// Delay line testbench

module tb_pipe;

  localparam int SIZES = 4;
  localparam int STAGES[SIZES] = '{0, 1, 2, 5};

  logic clk;
  logic [SIZES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar i = 0; i < SIZES; i++) begin : g_size
    pipe_harness #(
        .STAGES(STAGES[i]),
        .SEED  (500 + i)
    ) u_harness (
        .clk (clk),
        .done(done[i])
    );
  end

  initial begin
    wait (&done);
    $display("DONE tb_pipe");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_pipe timed out");
    $finish;
  end

endmodule : tb_pipe
