// SECDED encoder with line address

module abx_secded_enc
  import abx_secded_pkg::*;
#(
    parameter int ADDR_W = 16
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [ADDR_W-1:0] i_addr,
    output logic [CODE_W-1:0] o_code
);

  localparam int ROW_W = $clog2(CHECK_W);

  logic [ADDR_MAX_W-1:0] address;
  logic [CHECK_W-1:0] check;

  if (ADDR_W < 1 || ADDR_W > ADDR_MAX_W) begin : g_check
    $error("abx_secded_enc needs 1 <= ADDR_W <= %0d", ADDR_MAX_W);
  end

  // Select the data bits that feed one check bit
  function automatic logic [DATA_W-1:0] data_row(input logic [ROW_W-1:0] row);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < DATA_W; i++) begin
      mask[i] = DATA_COLUMN[i][row];
    end
    return mask;
  endfunction

  // Select the address bits that feed one check bit
  function automatic logic [ADDR_MAX_W-1:0] address_row(input logic [ROW_W-1:0] row);
    logic [ADDR_MAX_W-1:0] mask;
    for (int i = 0; i < ADDR_MAX_W; i++) begin
      mask[i] = (i < ADDR_W) && ADDR_COLUMN[i][row];
    end
    return mask;
  endfunction

  always_comb begin
    address = '0;
    address[ADDR_W-1:0] = i_addr;
  end

  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    localparam logic [DATA_W-1:0] DATA_ROW = data_row(ROW_W'(row));
    localparam logic [ADDR_MAX_W-1:0] ADDRESS_ROW = address_row(ROW_W'(row));

    assign check[row] = ^(i_data & DATA_ROW) ^ ^(address & ADDRESS_ROW);
  end

  assign o_code = {check, i_data};

endmodule : abx_secded_enc
