// SECDED testbench

module tb_secded;

  localparam int SIZES = 3;
  localparam int ADDR_W[SIZES] = '{16, 9, 1};

  logic [SIZES-1:0] done;

  for (genvar i = 0; i < SIZES; i++) begin : g_size
    secded_harness #(
        .ADDR_W(ADDR_W[i]),
        .SEED  (300 + i)
    ) u_harness (
        .done(done[i])
    );
  end

  initial begin
    wait (&done);
    $display("DONE tb_secded");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_secded timed out");
    $finish;
  end

endmodule : tb_secded
