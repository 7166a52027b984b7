// Check bits of a wide control word

module abx_feed_ecc_enc
  import abx_secded_pkg::*;
#(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned WORDS   = (WIDTH + DATA_W - 1) / DATA_W,
    localparam int unsigned CHECKS  = WORDS * CHECK_W
) (
    input  logic [ WIDTH-1:0] i_data,
    output logic [CHECKS-1:0] o_check
);

  logic [WORDS*DATA_W-1:0] padded;

  assign padded = (WORDS * DATA_W)'(i_data);

  // Encode each 64-bit word
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic [CODE_W-1:0] code;

    abx_secded_enc #(
        .ADDR_W(1)
    ) u_enc (
        .i_data(padded[w*DATA_W+:DATA_W]),
        .i_addr(1'b0),
        .o_code(code)
    );

    assign o_check[w*CHECK_W+:CHECK_W] = code[CODE_W-1:DATA_W];

    // The encoder passes the data through
    logic unused;
    assign unused = ^code[DATA_W-1:0];
  end

endmodule
