// Scratchpad line encoder

module abx_spad_enc
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input  line_t      i_data,
    input  line_addr_t i_addr,
    output code_line_t o_code
);

  // Encode each codeword with the line address folded in
  for (genvar cw = 0; cw < CW_PER_LINE; cw++) begin : g_cw
    abx_secded_enc #(
        .ADDR_W(SPAD_LINE_W)
    ) u_enc (
        .i_data(i_data[cw*64+:64]),
        .i_addr(i_addr),
        .o_code(o_code[cw])
    );
  end

endmodule : abx_spad_enc
