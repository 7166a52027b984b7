// Corrected read of a wide control word

module abx_feed_ecc_dec
  import abx_secded_pkg::*;
#(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned WORDS   = (WIDTH + DATA_W - 1) / DATA_W,
    localparam int unsigned CHECKS  = WORDS * CHECK_W
) (
    input  logic [ WIDTH-1:0] i_data,
    input  logic [CHECKS-1:0] i_check,
    output logic [ WIDTH-1:0] o_data
);

  logic [WORDS*DATA_W-1:0] padded;
  logic [WORDS*DATA_W-1:0] fixed;

  assign padded = (WORDS * DATA_W)'(i_data);

  // Correct each 64-bit word
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    abx_secded_dec #(
        .ADDR_W(1)
    ) u_dec (
        .i_code         ({i_check[w*CHECK_W+:CHECK_W], padded[w*DATA_W+:DATA_W]}),
        .i_addr         (1'b0),
        .o_data         (fixed[w*DATA_W+:DATA_W]),
        .o_corrected    (),
        .o_uncorrectable(),
        .o_syndrome     ()
    );
  end

  assign o_data = fixed[WIDTH-1:0];

  // Padding bits are always zero
  logic unused;
  assign unused = ^fixed;

endmodule
