// Request buffer testbench

module tb_req_buf;

  logic       clk;
  logic [1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  req_buf_harness #(
      .VOTE(1'b0),
      .SEED(700)
  ) u_plain (
      .clk (clk),
      .done(done[0])
  );

  req_buf_harness #(
      .VOTE(1'b1),
      .SEED(701)
  ) u_vote (
      .clk (clk),
      .done(done[1])
  );

  initial begin
    wait (&done);
    $display("DONE tb_req_buf");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_req_buf timed out");
    $finish;
  end

endmodule : tb_req_buf
