// Arbiter and encoder testbench

module tb_arb;

  localparam int ARB_SIZES = 5;
  localparam int ARB_N[ARB_SIZES] = '{2, 3, 5, 8, 16};
  localparam int ENCODER_SIZES = 6;
  localparam int ENCODER_N[ENCODER_SIZES] = '{2, 3, 7, 12, 33, 64};

  logic clk;
  logic [ARB_SIZES-1:0] arb_done;
  logic [ENCODER_SIZES-1:0] encoder_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar i = 0; i < ARB_SIZES; i++) begin : g_arb
    arb_harness #(
        .N   (ARB_N[i]),
        .SEED(100 + i)
    ) u_harness (
        .clk (clk),
        .done(arb_done[i])
    );
  end

  for (genvar i = 0; i < ENCODER_SIZES; i++) begin : g_encoder
    encoder_harness #(
        .N   (ENCODER_N[i]),
        .SEED(200 + i)
    ) u_harness (
        .done(encoder_done[i])
    );
  end

  initial begin
    wait (&arb_done && &encoder_done);
    $display("DONE tb_arb");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_arb timed out");
    $finish;
  end

endmodule : tb_arb
