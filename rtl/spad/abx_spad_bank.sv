// Scratchpad bank

module abx_spad_bank
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input  logic       i_clk,
    input  bank_req_t  i_req,
    output code_line_t o_rdata
);

  // Build the line from one codeword RAM per eight bytes
  for (genvar cw = 0; cw < CW_PER_LINE; cw++) begin : g_cw
    logic enable;

    // Enable every RAM on a read and only the selected ones on a write
    assign enable = i_req.valid && (!i_req.we || i_req.cw_en[cw]);

    abx_ram_sp #(
        .WIDTH(CW_W),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_we   (i_req.we),
        .i_addr (i_req.index),
        .i_wdata(i_req.code[cw]),
        .o_rdata(o_rdata[cw])
    );
  end

endmodule : abx_spad_bank
