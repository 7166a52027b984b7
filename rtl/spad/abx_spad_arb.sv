// Scratchpad bank arbiter

// The winner of a bank is the lowest index among its urgent requesters, or
// among all of them when none is urgent. o_ready[i] depends on the requests of
// the others but never on i_valid[i].
module abx_spad_arb
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_enable,
    input  logic  [REQS-1:0] i_valid,
    input  bank_t [REQS-1:0] i_bank,
    input  logic  [REQS-1:0] i_block,
    output logic  [REQS-1:0] o_ready,
    output logic  [REQS-1:0] o_grant
);

  logic [REQS-1:0] urgent_r;
  logic [REQS-1:0] contend;
  logic [REQS-1:0] lose;

  // Requests that can take their bank this cycle
  assign contend = i_valid & ~i_block;

  // Find a stronger contender on the same bank
  always_comb begin
    lose = '0;
    for (int unsigned mine = 0; mine < REQS; mine++) begin
      for (int unsigned other = 0; other < REQS; other++) begin
        if (other != mine && contend[other] && i_bank[other] == i_bank[mine]) begin
          if (urgent_r[other] && !urgent_r[mine]) begin
            lose[mine] = 1'b1;
          end else if (urgent_r[other] == urgent_r[mine] && other < mine) begin
            lose[mine] = 1'b1;
          end
        end
      end
    end
  end

  assign o_ready = {REQS{i_enable}} & ~i_block & ~lose;
  assign o_grant = i_valid & o_ready;

  // Age every waiting request
  for (genvar req = 0; req < REQS; req++) begin : g_age
    logic [WAIT_W-1:0] wait_r;
    logic [WAIT_W-1:0] wait_nxt;

    always_comb begin
      wait_nxt = '0;
      if (i_enable && i_valid[req] && !o_grant[req]) begin
        wait_nxt = (wait_r == '1) ? wait_r : wait_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r        <= '0;
        urgent_r[req] <= 1'b0;
      end else begin
        wait_r        <= wait_nxt;
        urgent_r[req] <= wait_nxt >= WAIT_W'(AGE_LIMIT);
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar req = 0; req < REQS; req++) begin : g_check
    // Bound every wait
    assert property (g_age[req].wait_r <= WAIT_W'(WAIT_MAX));
    assert property (urgent_r[req] == (g_age[req].wait_r >= WAIT_W'(AGE_LIMIT)));

    // Grant at most one requester per bank
    for (genvar other = req + 1; other < REQS; other++) begin : g_pair
      assert property (o_grant[req] && o_grant[other] |-> i_bank[req] != i_bank[other]);
    end
  end
`endif

endmodule : abx_spad_arb
