// Lowest-index priority encoder

module abx_prio_enc #(
    parameter  int N     = 8,
    localparam int IDX_W = $clog2(N)
) (
    input  logic [    N-1:0] i_req,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  logic [N-1:0] below;

  if (N < 2) begin : g_check
    $error("abx_prio_enc needs N >= 2");
  end

  // Mark requests below each position with a log-depth prefix OR
  always_comb begin
    below = i_req << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  // Keep the lowest request
  assign o_onehot = i_req & ~below;
  assign o_valid  = |i_req;

  // Encode the winner
  always_comb begin
    o_idx = '0;
    for (int i = 0; i < N; i++) begin
      o_idx = o_idx | ({IDX_W{o_onehot[i]}} & IDX_W'(unsigned'(i)));
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(o_onehot));
    assert final (o_valid == (o_onehot != '0));
  end
`endif

endmodule : abx_prio_enc
