// Random run of a formal harness

`ifndef FV_TOP
`define FV_TOP abx_fv_cmpl
`endif
`ifndef FV_CHOICE
`define FV_CHOICE abx_fv_pkg::cmpl_choice_t
`endif

module abx_fv_tb;

  localparam int unsigned WORDS = ($bits(`FV_CHOICE) + 31) / 32;

  logic                       clk;
  logic                       rst_n;
  `FV_CHOICE                  choice;
  logic [WORDS*32-1:0]        bits;
  int unsigned                cycles;
  int unsigned                seed;

  `FV_TOP u_fv (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_choice(choice)
  );

  // Draw every choice bit afresh each cycle
  task automatic draw();
    for (int w = 0; w < WORDS; w++) begin
      bits[32*w+:32] = $urandom();
    end
    choice = `FV_CHOICE'(bits[$bits(`FV_CHOICE)-1:0]);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 200000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if ($test$plusargs("vcd")) begin
      $dumpfile("fv.vcd");
      $dumpvars(0, abx_fv_tb);
    end
    rst_n = 1'b0;
    draw();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("Running %m for %0d cycles", cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      draw();
      if (c % 50000 == 49999) begin
        $display("  cycle %0d", c + 1);
      end
    end
    $display("DONE %0d cycles", cycles);
    $finish;
  end

endmodule
