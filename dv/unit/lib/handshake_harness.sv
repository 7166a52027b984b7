// Handshake harness

// One harness per configuration of abx_fifo, abx_fifo_ram and abx_reg_slice.
// Each drives random traffic with backpressure, resets in mid-traffic and
// checks the outputs every cycle against a queue model.
module handshake_harness #(
    parameter string KIND  = "abx_fifo",
    parameter int    WIDTH = 16,
    parameter int    DEPTH = 4,
    parameter int    SEED  = 1
) (
    input  logic clk,
    output logic done
);

  localparam int CAPACITY = (KIND == "abx_reg_slice") ? 2 : DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int errors;
  int pushes;
  int pops;
  int bubbles;
  int wait_cycles;
  int reset_cycles;
  string name;
  bit pushed;

  if (KIND == "abx_fifo") begin : g_dut
    abx_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end else if (KIND == "abx_fifo_ram") begin : g_dut
    abx_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end else begin : g_dut
    abx_reg_slice #(
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
    assign count = COUNT_W'(model.size());
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %0t: %s", name, $time, message);
    end
  endfunction

  // Check outputs against the model, then apply this edge's transfers
  task automatic check_edge();
    bit first_cycle;
    pushed = 1'b0;
    if (!rst_n) begin
      if (out_valid || in_ready) begin
        fail($sformatf("valid %0b ready %0b while in reset", out_valid, in_ready));
      end
      reset_cycles = reset_cycles + 1;
      model.delete();
      wait_cycles = 0;
    end else begin
      // o_ready may stay low in the first cycle after reset
      first_cycle  = reset_cycles != 0;
      reset_cycles = 0;
      if (int'(count) != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (!first_cycle && in_ready != (model.size() < CAPACITY)) begin
        fail($sformatf("ready %0b with %0d of %0d held", in_ready, model.size(), CAPACITY));
      end
      if (out_valid && model.size() == 0) begin
        fail("valid while the model is empty");
      end else if (out_valid && out_data != model[0]) begin
        fail($sformatf("data %h, expected %h", out_data, model[0]));
      end
      if (KIND == "abx_fifo_ram") begin
        // One bubble is allowed behind an in-flight RAM read
        if (!out_valid && model.size() != 0) begin
          bubbles++;
          if (wait_cycles >= 1) begin
            fail("entry not shown within two cycles");
          end
          wait_cycles = wait_cycles + 1;
        end else begin
          wait_cycles = 0;
        end
      end else if (out_valid != (model.size() != 0)) begin
        fail($sformatf("valid %0b with %0d held", out_valid, model.size()));
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
        pushed = 1'b1;
      end
    end
  endtask

  initial begin
    reset_cycles = 0;
    wait_cycles = 0;
    pushed = 1'b0;
    forever begin
      @(posedge clk);
      check_edge();
    end
  end

  // Check that o_ready ignores i_ready within a cycle
  task automatic probe_ready();
    logic ready_before;
    #1 ready_before = in_ready;
    out_ready = !out_ready;
    #1 if (in_ready != ready_before) fail("o_ready follows i_ready combinationally");
    out_ready = !out_ready;
  endtask

  // Drive one cycle, holding an offered word until it is taken
  task automatic drive(input int valid_pct, input int ready_pct);
    @(negedge clk);
    if (!in_valid || pushed) begin
      in_valid = ($urandom_range(99) < valid_pct);
      in_data  = WIDTH'($urandom());
    end
    out_ready = ($urandom_range(99) < ready_pct);
    probe_ready();
  endtask

  task automatic run(input int cycles, input int valid_pct, input int ready_pct);
    repeat (cycles) drive(valid_pct, ready_pct);
  endtask

  // Reset in mid-traffic and offer a word in the first cycle after it
  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      in_valid  = ($urandom_range(1) == 1);
      in_data   = WIDTH'($urandom());
      out_ready = ($urandom_range(1) == 1);
      @(negedge clk);
    end
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_data = WIDTH'($urandom());
    out_ready = 1'b1;
  endtask

  task automatic throughput(input int cycles);
    int start;
    run(8, 100, 100);
    start = pops;
    run(cycles, 100, 100);
    if (pops - start < cycles) begin
      fail($sformatf("%0d pops in %0d cycles at full rate", pops - start, cycles));
    end
  endtask

  initial begin
    name = (KIND == "abx_reg_slice") ? $sformatf("%s width %0d", KIND, WIDTH) :
        $sformatf("%s depth %0d width %0d", KIND, DEPTH, WIDTH);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    bubbles = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: random traffic", name);
    run(500, 50, 50);
    run(300, 90, 30);
    run(300, 30, 90);
    run(200, 100, 0);
    run(200, 0, 100);
    run(500, 70, 70);

    $display("%s: full rate", name);
    throughput(200);

    $display("%s: reset in mid-traffic", name);
    for (int i = 0; i < 20; i++) begin
      run($urandom_range(40, 1), 80, $urandom_range(100));
      reset_pulse($urandom_range(3, 1));
    end
    run(300, 60, 60);

    $display("%s: drain", name);
    run(3 * DEPTH + 10, 0, 100);
    if (model.size() != 0) begin
      fail($sformatf("%0d entries left after drain", model.size()));
    end

    if (errors == 0) begin
      $display("PASS %s (%0d pushes, %0d pops, %0d bubbles)", name, pushes, pops, bubbles);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : handshake_harness

