// Dispatch offers in acceptance order

module abx_ring_disp
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_alloc_valid,
    input  ctx_t                  i_alloc_ctx,
    input  logic [   NUM_CTX-1:0] i_ctx_busy,
    input  qid_t [   NUM_CTX-1:0] i_ctx_qid,
    input  logic [   NUM_CTX-1:0] i_ctx_ready,
    input  logic [   NUM_CTX-1:0] i_ctx_failed,
    input  logic [   NUM_CTX-1:0] i_ctx_abort,
    output logic [NUM_QUEUES-1:0] o_disp_valid,
    output ctx_t [NUM_QUEUES-1:0] o_disp_ctx,
    input  logic [NUM_QUEUES-1:0] i_disp_take
);

  // older_r[a][b]: context a was allocated before context b
  logic [NUM_CTX-1:0][NUM_CTX-1:0] older_r;
  logic [NUM_CTX-1:0] taken_r;
  logic [NUM_CTX-1:0] waiting;
  logic [NUM_QUEUES-1:0][NUM_CTX-1:0] oldest;
  logic [NUM_QUEUES-1:0] oldest_valid;
  logic [NUM_QUEUES-1:0][NUM_CTX-1:0] oldest_onehot;

  // Jobs not yet dispatched, not failed and not aborted
  assign waiting = i_ctx_busy & ~taken_r & ~i_ctx_failed & ~i_ctx_abort;

  // Oldest waiting job of each queue, by a parallel compare of the contexts
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        oldest[q][c] = waiting[c] && i_ctx_qid[c] == qid_t'(q);
        for (int d = 0; d < NUM_CTX; d++) begin
          if (d != c && waiting[d] && i_ctx_qid[d] == qid_t'(q) && older_r[d][c]) begin
            oldest[q][c] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_offer
    abx_onehot_to_idx #(
        .N(NUM_CTX)
    ) u_index (
        .i_req   (oldest[q]),
        .o_valid (oldest_valid[q]),
        .o_idx   (o_disp_ctx[q]),
        .o_onehot(oldest_onehot[q])
    );

    // Offer only a finished walk, so a walking job holds back later ones
    assign o_disp_valid[q] = oldest_valid[q] && |(oldest_onehot[q] & i_ctx_ready);
  end

  // A new context is younger than every other
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
      taken_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          older_r[c][i_alloc_ctx] <= ctx_t'(c) != i_alloc_ctx;
          older_r[i_alloc_ctx][c] <= 1'b0;
        end
        taken_r[i_alloc_ctx] <= 1'b0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_disp_take[q]) begin
          taken_r[o_disp_ctx[q]] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_assert
    assert property ($onehot0(oldest[q]));
    assert property (i_disp_take[q] |-> o_disp_valid[q]);
    // An offer holds until taken, unless its job is aborted
    assert property (o_disp_valid[q] && !i_disp_take[q] |=> (o_disp_valid[q] && $stable(
        o_disp_ctx[q]
    )) || i_ctx_abort[$past(
        o_disp_ctx[q]
    )]);
  end
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_order
    for (genvar d = 0; d < NUM_CTX; d++) begin : g_pair
      if (c != d) begin : g_distinct
        assert property (i_ctx_busy[c] && i_ctx_busy[d] |-> older_r[c][d] != older_r[d][c]);
      end
    end
  end
`endif

endmodule : abx_ring_disp
