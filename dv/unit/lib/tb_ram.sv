// RAM wrapper testbench

module tb_ram;

  localparam int LANES = 4;
  localparam int BANK_DEPTH = 8;
  localparam int FIFO_DEPTH = 12;
  localparam int CODE_W = 72;

  logic clk;
  logic [1:0] done;

  logic bank_en;
  logic bank_we;
  logic [$clog2(BANK_DEPTH)-1:0] bank_addr;
  logic [LANES-1:0][CODE_W-1:0] bank_wdata;
  logic [LANES-1:0][CODE_W-1:0] bank_rdata;

  logic rst_n;
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [15:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [15:0] fifo_out_data;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ram_harness #(
      .WIDTH(72),
      .DEPTH(13),
      .SEED (401)
  ) u_wide (
      .clk (clk),
      .done(done[0])
  );

  ram_harness #(
      .WIDTH(8),
      .DEPTH(64),
      .SEED (402)
  ) u_narrow (
      .clk (clk),
      .done(done[1])
  );

  ram_bank #(
      .LANES(LANES),
      .WIDTH(CODE_W),
      .DEPTH(BANK_DEPTH)
  ) u_bank (
      .clk  (clk),
      .en   (bank_en),
      .we   (bank_we),
      .addr (bank_addr),
      .wdata(bank_wdata),
      .rdata(bank_rdata)
  );

  abx_fifo_ram #(
      .WIDTH(16),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(fifo_in_valid),
      .o_ready(fifo_in_ready),
      .i_data (fifo_in_data),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_data),
      .o_count(fifo_count)
  );

  function automatic void fail(input string message);
    errors++;
    $display("corruption hooks: %0t: %s", $time, message);
  endfunction

  // Reach RAMs inside a generate loop by hierarchical name
  task automatic corrupt_bank();
    logic [LANES-1:0][CODE_W-1:0] written;
    logic [CODE_W-1:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      written[lane] = CODE_W'({$urandom(), $urandom(), $urandom()});
    end
    @(negedge clk);
    bank_en = 1'b1;
    bank_we = 1'b1;
    bank_addr = 3;
    bank_wdata = written;
    @(negedge clk);
    bank_en = 1'b0;

    u_bank.g_lane[2].u_ram.flip_bit(3, 5);
    u_bank.g_lane[0].u_ram.flip_bit(3, 71);
    word = ~written[3];
    u_bank.g_lane[3].u_ram.poke(3, word);
    if (u_bank.g_lane[1].u_ram.peek(3) !== written[1]) begin
      fail("peek through g_lane[1] differs from the written word");
    end
    written[2][5] = !written[2][5];
    written[0][71] = !written[0][71];
    written[3] = word;

    @(negedge clk);
    bank_en = 1'b1;
    bank_we = 1'b0;
    @(negedge clk);
    bank_en = 1'b0;
    if (bank_rdata !== written) begin
      fail($sformatf("bank read %h, expected %h", bank_rdata, written));
    end
  endtask

  // Corrupt a word waiting in the RAM of abx_fifo_ram
  task automatic corrupt_fifo();
    logic [15:0] words[FIFO_DEPTH];
    int found;
    @(negedge clk);
    rst_n = 1'b0;
    fifo_out_ready = 1'b0;
    fifo_in_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      words[i] = 16'(1000 + 37 * i);
      fifo_in_valid = 1'b1;
      fifo_in_data = words[i];
      @(posedge clk);
      while (!fifo_in_ready) @(posedge clk);
      @(negedge clk);
    end
    fifo_in_valid = 1'b0;
    @(negedge clk);
    if (int'(fifo_count) != FIFO_DEPTH || fifo_in_ready) begin
      fail($sformatf("FIFO holds %0d with ready %0b after the fill", fifo_count, fifo_in_ready));
    end

    // Find the RAM address of the last word by peeking
    found = -1;
    for (int addr = 0; addr < FIFO_DEPTH; addr++) begin
      if (u_fifo.u_ram.peek(addr) === words[FIFO_DEPTH-1]) begin
        found = addr;
      end
    end
    if (found < 0) begin
      fail("last FIFO word not found in its RAM");
      return;
    end
    u_fifo.u_ram.flip_bit(found, 9);
    words[FIFO_DEPTH-1][9] = !words[FIFO_DEPTH-1][9];

    fifo_out_ready = 1'b1;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      @(posedge clk);
      while (!fifo_out_valid) @(posedge clk);
      if (fifo_out_data !== words[i]) begin
        fail($sformatf("FIFO word %0d is %h, expected %h", i, fifo_out_data, words[i]));
      end
      @(negedge clk);
    end
  endtask

  initial begin
    errors = 0;
    bank_en = 1'b0;
    bank_we = 1'b0;
    bank_addr = '0;
    bank_wdata = '0;
    rst_n = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;

    $display("corruption hooks: generate-loop bank and abx_fifo_ram");
    corrupt_bank();
    corrupt_fifo();
    if (errors == 0) begin
      $display("PASS corruption hooks through generate scopes and abx_fifo_ram");
    end else begin
      $display("FAIL corruption hooks (%0d errors)", errors);
    end

    wait (&done);
    $display("DONE tb_ram");
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_ram timed out");
    $finish;
  end

endmodule : tb_ram
