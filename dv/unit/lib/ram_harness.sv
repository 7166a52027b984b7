// RAM wrapper harness

// Drives one abx_ram_sp and one abx_ram_1r1w with random traffic, checks
// every read against an array model and corrupts words through the
// wrappers' testbench functions.
module ram_harness #(
    parameter int WIDTH = 72,
    parameter int DEPTH = 16,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic sp_en;
  logic sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [WIDTH-1:0] sp_wdata;
  logic [WIDTH-1:0] sp_rdata;
  logic tp_we;
  logic [ADDR_W-1:0] tp_waddr;
  logic [WIDTH-1:0] tp_wdata;
  logic tp_re;
  logic [ADDR_W-1:0] tp_raddr;
  logic [WIDTH-1:0] tp_rdata;

  logic [WIDTH-1:0] sp_model[DEPTH];
  logic [WIDTH-1:0] tp_model[DEPTH];
  logic [WIDTH-1:0] sp_expect;
  logic [WIDTH-1:0] tp_expect;
  bit sp_known;
  bit tp_known;
  string name;
  int errors;
  int sp_reads;
  int tp_reads;
  int collisions;

  abx_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sp (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  abx_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tp (
      .i_clk  (clk),
      .i_we   (tp_we),
      .i_waddr(tp_waddr),
      .i_wdata(tp_wdata),
      .i_re   (tp_re),
      .i_raddr(tp_raddr),
      .o_rdata(tp_rdata)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %0t: %s", name, $time, message);
    end
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Compare read data, then apply this edge to the models
  task automatic check_edge();
    if (sp_known && sp_rdata !== sp_expect) begin
      fail($sformatf("single-port read %h, expected %h", sp_rdata, sp_expect));
    end
    if (tp_known && tp_rdata !== tp_expect) begin
      fail($sformatf("two-port read %h, expected %h", tp_rdata, tp_expect));
    end
    if (sp_en && !sp_we) begin
      sp_expect = sp_model[sp_addr];
      sp_known  = 1'b1;
      sp_reads++;
    end
    if (sp_en && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
    end
    // A read of the address being written returns the old word
    if (tp_re) begin
      tp_expect = tp_model[tp_raddr];
      tp_known  = 1'b1;
      tp_reads++;
      if (tp_we && tp_waddr == tp_raddr) begin
        collisions++;
      end
    end
    if (tp_we) begin
      tp_model[tp_waddr] = tp_wdata;
    end
  endtask

  initial begin
    sp_known = 1'b0;
    tp_known = 1'b0;
    forever begin
      @(posedge clk);
      check_edge();
    end
  end

  task automatic idle();
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_we = 1'b0;
    tp_re = 1'b0;
  endtask

  task automatic random_cycle(input int collide_pct);
    sp_en = ($urandom_range(99) < 70);
    sp_we = ($urandom_range(1) == 1);
    sp_addr = random_addr();
    sp_wdata = random_word();
    tp_we = ($urandom_range(99) < 60);
    tp_re = ($urandom_range(99) < 60);
    tp_waddr = random_addr();
    tp_raddr = ($urandom_range(99) < collide_pct) ? tp_waddr : random_addr();
    tp_wdata = random_word();
  endtask

  // Read one address of both RAMs so the check sees it next edge
  task automatic read_back(input logic [ADDR_W-1:0] addr);
    @(negedge clk);
    idle();
    sp_en = 1'b1;
    sp_addr = addr;
    tp_re = 1'b1;
    tp_raddr = addr;
    @(negedge clk);
    idle();
  endtask

  initial begin
    name = $sformatf("abx_ram_sp and abx_ram_1r1w %0dx%0d", DEPTH, WIDTH);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    sp_reads = 0;
    tp_reads = 0;
    collisions = 0;
    idle();
    sp_addr  = '0;
    sp_wdata = '0;
    tp_waddr = '0;
    tp_raddr = '0;
    tp_wdata = '0;

    $display("%s: fill", name);
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = ADDR_W'(addr);
      sp_wdata = random_word();
      tp_we = 1'b1;
      tp_waddr = ADDR_W'(addr);
      tp_wdata = random_word();
    end

    $display("%s: random traffic", name);
    for (int cycle = 0; cycle < 4000; cycle++) begin
      @(negedge clk);
      random_cycle(cycle < 2000 ? 5 : 40);
    end

    $display("%s: idle cycles and write strobes without enable", name);
    @(negedge clk);
    idle();
    repeat (5) @(negedge clk);
    for (int cycle = 0; cycle < 200; cycle++) begin
      @(negedge clk);
      random_cycle(10);
      if (!sp_en) begin
        sp_we = 1'b1;
      end
    end
    @(negedge clk);
    idle();

    $display("%s: peek, poke and flip_bit", name);
    @(negedge clk);
    for (int addr = 0; addr < DEPTH; addr++) begin
      if (u_sp.peek(addr) !== sp_model[addr] || u_tp.peek(addr) !== tp_model[addr]) begin
        fail($sformatf("peek(%0d) differs from the model", addr));
      end
    end
    for (int trial = 0; trial < 50; trial++) begin
      int addr;
      int bit_index;
      logic [WIDTH-1:0] word;
      addr = $urandom_range(DEPTH - 1);
      bit_index = $urandom_range(WIDTH - 1);
      word = random_word();
      u_sp.flip_bit(addr, bit_index);
      sp_model[addr][bit_index] = !sp_model[addr][bit_index];
      u_tp.poke(addr, word);
      tp_model[addr] = word;
      read_back(ADDR_W'(addr));
      if (u_sp.peek(addr) !== sp_model[addr] || u_tp.peek(addr) !== word) begin
        fail($sformatf("peek(%0d) misses the corruption", addr));
      end
      u_tp.flip_bit(addr, WIDTH - 1 - bit_index);
      tp_model[addr][WIDTH-1-bit_index] = !tp_model[addr][WIDTH-1-bit_index];
      u_sp.poke(addr, ~word);
      sp_model[addr] = ~word;
      read_back(ADDR_W'(addr));
    end
    repeat (2) @(negedge clk);

    if (errors == 0) begin
      $display("PASS %s (%0d and %0d reads, %0d same-address collisions)", name, sp_reads,
               tp_reads, collisions);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : ram_harness
