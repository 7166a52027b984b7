// SECDED decoder with line address

// The line address enters the check bits through distinct even-weight
// columns that all contain check bit 7, so an address difference alone always
// leaves an even syndrome. An odd number of differing bits keeps bit 7 set and
// two differing bits never cancel, so such reads are reported uncorrectable.
// An even number of four or more can cancel and pass as clean (address bits
// 0, 1, 2 and 7 do). An address difference together with a data bit error
// gives an odd syndrome that can be miscorrected.
module abx_secded_dec
  import abx_secded_pkg::*;
#(
    parameter int ADDR_W = 16
) (
    input  logic [ CODE_W-1:0] i_code,
    input  logic [ ADDR_W-1:0] i_addr,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_corrected,
    output logic               o_uncorrectable,
    output logic [CHECK_W-1:0] o_syndrome
);

  logic [ CODE_W-1:0] expected_code;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_hit;
  logic [CHECK_W-1:0] check_hit;

  // Recompute the check bits
  abx_secded_enc #(
      .ADDR_W(ADDR_W)
  ) u_enc (
      .i_data(i_code[DATA_W-1:0]),
      .i_addr(i_addr),
      .o_code(expected_code)
  );

  assign syndrome = expected_code[CODE_W-1:DATA_W] ^ i_code[CODE_W-1:DATA_W];

  // Match the syndrome against every column
  for (genvar i = 0; i < DATA_W; i++) begin : g_data_hit
    assign data_hit[i] = syndrome == DATA_COLUMN[i];
  end

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check_hit
    assign check_hit[row] = syndrome == CHECK_W'(1 << row);
  end

  // Flip a single failing data bit
  assign o_data = expected_code[DATA_W-1:0] ^ data_hit;
  assign o_corrected = (data_hit != '0) || (check_hit != '0);
  assign o_uncorrectable = (syndrome != '0) && !o_corrected;
  assign o_syndrome = syndrome;

`ifndef SYNTHESIS
  always_comb begin
    assert final (!(o_corrected && o_uncorrectable));
    assert final ($onehot0({data_hit, check_hit}));
  end
`endif

endmodule : abx_secded_dec
