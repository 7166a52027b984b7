// Handshake block testbench

module tb_handshake;

  localparam int HARNESSES = 12;
  localparam string KIND[HARNESSES] = '{
      "abx_fifo",
      "abx_fifo",
      "abx_fifo",
      "abx_fifo",
      "abx_fifo_ram",
      "abx_fifo_ram",
      "abx_fifo_ram",
      "abx_fifo_ram",
      "abx_fifo_ram",
      "abx_fifo_ram",
      "abx_reg_slice",
      "abx_reg_slice"
  };
  localparam int DEPTH[HARNESSES] = '{2, 3, 5, 8, 2, 3, 4, 7, 16, 37, 2, 2};
  localparam int WIDTH[HARNESSES] = '{16, 16, 16, 1, 16, 16, 16, 16, 16, 72, 16, 1};

  logic clk;
  logic [HARNESSES-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  for (genvar i = 0; i < HARNESSES; i++) begin : g_harness
    handshake_harness #(
        .KIND (KIND[i]),
        .WIDTH(WIDTH[i]),
        .DEPTH(DEPTH[i]),
        .SEED (10 + i)
    ) u_harness (
        .clk (clk),
        .done(done[i])
    );
  end

  initial begin
    wait (&done);
    $display("DONE tb_handshake");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_handshake timed out");
    $finish;
  end

endmodule : tb_handshake
