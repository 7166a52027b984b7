// Round-robin arbiter harness

module arb_harness #(
    parameter int N    = 4,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done
);

  localparam int IDX_W = $clog2(N);

  logic rst_n;
  logic [N-1:0] req;
  logic accept;
  logic [N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic grant_valid;

  string name;
  int pointer;
  int errors;
  int accepts;
  int waits[N];
  bit hold_mode;
  logic [N-1:0] taken;

  abx_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_accept   (accept),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("%s: %0t: %s", name, $time, message);
    end
  endfunction

  // Compare with the first request at or after the model pointer
  task automatic check_edge();
    int winner;
    winner = -1;
    for (int step = 0; step < N; step++) begin
      if (winner < 0 && req[(pointer+step)%N]) begin
        winner = (pointer + step) % N;
      end
    end
    taken = '0;
    if (!rst_n) begin
      pointer = 0;
      return;
    end
    if (grant_valid != (winner >= 0)) begin
      fail($sformatf("valid %0b for requests %b", grant_valid, req));
    end
    if (winner >= 0) begin
      if (grant != N'(1) << winner || int'(grant_idx) != winner) begin
        fail($sformatf(
             "grant %b idx %0d, expected %0d (requests %b, pointer %0d)",
             grant,
             grant_idx,
             winner,
             req,
             pointer
             ));
      end
    end else if (grant != '0) begin
      fail($sformatf("grant %b without requests", grant));
    end
    if (accept && winner >= 0) begin
      accepts++;
      // Check that no held request waits more than N - 1 grants
      for (int i = 0; i < N; i++) begin
        if (i == winner) begin
          waits[i] = 0;
        end else if (hold_mode && req[i]) begin
          waits[i]++;
          if (waits[i] > N - 1) begin
            fail($sformatf("requester %0d passed over %0d times", i, waits[i]));
          end
        end
      end
      taken   = N'(1) << winner;
      pointer = (winner + 1) % N;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      check_edge();
    end
  end

  task automatic random_cycles(input int cycles, input int req_pct, input int accept_pct);
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        req[i] = ($urandom_range(99) < req_pct);
      end
      accept = ($urandom_range(99) < accept_pct);
    end
  endtask

  // Hold each request until its grant is accepted
  task automatic held_cycles(input int cycles, input int req_pct, input int accept_pct);
    hold_mode = 1'b1;
    for (int i = 0; i < N; i++) begin
      waits[i] = 0;
    end
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        if (!req[i] || taken[i]) begin
          req[i]   = ($urandom_range(99) < req_pct);
          waits[i] = 0;
        end
      end
      accept = ($urandom_range(99) < accept_pct);
    end
    hold_mode = 1'b0;
  endtask

  initial begin
    name = $sformatf("abx_rr_arb N=%0d", N);
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    accepts = 0;
    hold_mode = 1'b0;
    pointer = 0;
    rst_n = 1'b0;
    req = '0;
    accept = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: random requests", name);
    random_cycles(1000, 50, 50);
    random_cycles(500, 20, 90);
    random_cycles(500, 90, 20);

    $display("%s: held requests", name);
    held_cycles(1000, 100, 100);
    held_cycles(1000, 60, 40);

    $display("%s: reset in mid-traffic", name);
    for (int i = 0; i < 10; i++) begin
      random_cycles($urandom_range(20, 1), 70, 70);
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n  = 1'b1;
      req    = N'($urandom());
      accept = 1'b1;
    end
    random_cycles(200, 50, 50);

    if (errors == 0) begin
      $display("PASS %s (%0d grants accepted)", name, accepts);
    end else begin
      $display("FAIL %s (%0d errors)", name, errors);
    end
    done = 1'b1;
  end

endmodule : arb_harness
