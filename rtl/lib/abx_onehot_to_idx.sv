// One-hot to index encoder

// The input must be one-hot or zero. The ports match abx_prio_enc, so either
// module can be dropped in where the request vector is known to be one-hot,
// and this one skips the prefix OR.
module abx_onehot_to_idx #(
    parameter  int N     = 8,
    localparam int IDX_W = $clog2(N)
) (
    input  logic [    N-1:0] i_req,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  if (N < 2) begin : g_check
    $error("abx_onehot_to_idx needs N >= 2");
  end

  assign o_onehot = i_req;
  assign o_valid  = |i_req;

  // OR together the indices of set bits
  always_comb begin
    o_idx = '0;
    for (int i = 0; i < N; i++) begin
      o_idx = o_idx | ({IDX_W{i_req[i]}} & IDX_W'(unsigned'(i)));
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(i_req))
    else $error("abx_onehot_to_idx: input %b is not one-hot", i_req);
  end
`endif

endmodule : abx_onehot_to_idx
