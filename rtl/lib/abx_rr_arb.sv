// Round-robin arbiter

module abx_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_accept,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  // Requesters at or after the pointer, as a thermometer mask
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic masked_valid;
  logic [IDX_W-1:0] masked_idx;
  logic [N-1:0] masked_grant;
  logic any_valid;
  logic [IDX_W-1:0] any_idx;
  logic [N-1:0] any_grant;
  logic [N-1:0] after_winner;

  if (N < 2) begin : g_check
    $error("abx_rr_arb needs N >= 2");
  end

  assign masked_req = i_req & mask_r;

  abx_prio_enc #(
      .N(N)
  ) u_masked (
      .i_req   (masked_req),
      .o_valid (masked_valid),
      .o_idx   (masked_idx),
      .o_onehot(masked_grant)
  );

  abx_prio_enc #(
      .N(N)
  ) u_any (
      .i_req   (i_req),
      .o_valid (any_valid),
      .o_idx   (any_idx),
      .o_onehot(any_grant)
  );

  // Prefer the first request at or after the pointer, else wrap
  assign o_grant = masked_valid ? masked_grant : any_grant;
  assign o_grant_idx = masked_valid ? masked_idx : any_idx;
  assign o_valid = any_valid;

  // Mark positions after the winner with a log-depth prefix OR
  always_comb begin
    after_winner = o_grant << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      after_winner = after_winner | (after_winner << shift);
    end
  end

  // Move the pointer past an accepted winner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_accept && o_valid) begin
      mask_r <= after_winner;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property ($onehot0(o_grant));
  assert property (o_valid == (o_grant != '0));
  assert property ((o_grant & ~i_req) == '0);
  assert property (o_valid |-> o_grant[o_grant_idx]);
  assert property ((mask_r & (mask_r - 1'b1)) == (mask_r << 1) || mask_r == '0);
`endif

endmodule : abx_rr_arb
