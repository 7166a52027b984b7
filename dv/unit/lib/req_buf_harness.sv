// Request buffer harness

module req_buf_harness #(
    parameter int WIDTH = 12,
    parameter bit VOTE  = 1'b0,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done
);

  typedef struct {
    logic [WIDTH-1:0] data;
    bit               stale;
  } entry_t;

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             drop;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic             out_stale;
  logic             out_empty;

  entry_t           model      [$];
  string            name;
  int               errors;
  int               taken;
  int               stale_taken;
  int               dropped;

  abx_req_buf #(
      .WIDTH(WIDTH),
      .VOTE (VOTE)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .i_drop (drop),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_stale(out_stale),
      .o_empty(out_empty)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %0t: %s", name, $time, message);
    end
  endfunction

  // Check the outputs against the model, then step it
  task automatic check_edge();
    entry_t entry;
    if (in_ready != (model.size() < 2)) begin
      fail($sformatf("ready %0b with %0d entries", in_ready, model.size()));
    end
    if (out_valid != (model.size() > 0) || out_empty != (model.size() == 0)) begin
      fail($sformatf("valid %0b empty %0b with %0d entries", out_valid, out_empty, model.size()));
    end
    if (model.size() > 0 && (out_data !== model[0].data || out_stale != model[0].stale)) begin
      fail($sformatf("head %h stale %0b, expected %h stale %0b", out_data, out_stale,
                     model[0].data, model[0].stale));
    end
    if (out_valid && out_ready) begin
      void'(model.pop_front());
      taken++;
      stale_taken += int'(out_stale);
    end
    if (drop) begin
      if (model.size() > 0 && !(out_valid && out_ready)) begin
        entry = model[0];
        entry.stale = 1'b1;
        dropped += model.size() - 1;
        model = '{entry};
      end else begin
        dropped += model.size();
        model.delete();
      end
    end
    if (in_valid && in_ready && !drop) begin
      entry.data = in_data;
      entry.stale = 1'b0;
      model.push_back(entry);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        check_edge();
      end else begin
        if (out_valid || in_ready) begin
          fail("valid or ready in reset");
        end
        model.delete();
      end
    end
  end

  task automatic run(input int cycles, input int valid_pct, input int ready_pct,
                     input int drop_pct);
    repeat (cycles) begin
      @(negedge clk);
      in_valid  = ($urandom_range(99) < valid_pct);
      in_data   = WIDTH'($urandom());
      out_ready = ($urandom_range(99) < ready_pct);
      drop      = ($urandom_range(99) < drop_pct);
    end
  endtask

  initial begin
    name = $sformatf("abx_req_buf VOTE=%0d", VOTE);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    taken = 0;
    stale_taken = 0;
    dropped = 0;
    rst_n = 1'b0;
    in_valid = 1'b1;
    in_data = '0;
    out_ready = 1'b1;
    drop = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: full rate", name);
    run(500, 100, 100, 0);
    if (taken < 495) begin
      fail($sformatf("%0d of 500 taken at full rate", taken));
    end

    $display("%s: random traffic with drops", name);
    run(4000, 60, 50, 5);
    run(1000, 100, 20, 2);

    $display("%s: reset in mid-traffic", name);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    run(1000, 70, 70, 3);

    @(negedge clk);
    in_valid = 1'b0;
    drop = 1'b0;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    if (stale_taken == 0 || dropped == 0) begin
      fail($sformatf("drops not exercised: %0d stale taken, %0d dropped", stale_taken, dropped));
    end
    if (errors == 0) begin
      $display("PASS %s (%0d taken, %0d stale, %0d dropped)", name, taken, stale_taken, dropped);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : req_buf_harness
