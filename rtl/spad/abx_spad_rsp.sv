// Scratchpad read return

module abx_spad_rsp
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read accepted for this requester
    input logic       i_accept,
    input line_addr_t i_addr,
    input bank_t      i_bank,

    // Read data of every bank
    input code_line_t [NUM_BANKS-1:0] i_bank_rdata,

    // Decoded response
    output logic       o_valid,
    output line_addr_t o_addr,
    output line_t      o_data,
    output cw_mask_t   o_corrected,
    output cw_mask_t   o_uncorrectable
);

  // Bank access and RAM read stages
  logic                       access_valid_r;
  line_addr_t                 access_addr_r;
  bank_t                      access_bank_r;
  logic                       read_valid_r;
  line_addr_t                 read_addr_r;
  logic       [NUM_BANKS-1:0] read_select_r;
  code_line_t                 read_code;

  // Return crossbar register
  logic                       code_valid_r;
  line_addr_t                 code_addr_r;
  code_line_t                 code_r;

  // Decoder
  line_t                      decoded;
  cw_mask_t                   corrected;
  cw_mask_t                   uncorrectable;

  // Response register
  logic                       rsp_valid_r;
  line_addr_t                 rsp_addr_r;
  line_t                      rsp_data_r;
  cw_mask_t                   rsp_corrected_r;
  cw_mask_t                   rsp_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
      read_valid_r   <= 1'b0;
      code_valid_r   <= 1'b0;
      rsp_valid_r    <= 1'b0;
    end else begin
      access_valid_r <= i_accept;
      read_valid_r   <= access_valid_r;
      code_valid_r   <= read_valid_r;
      rsp_valid_r    <= code_valid_r;
    end
  end

  // Follow the read through its bank
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      access_addr_r <= i_addr;
      access_bank_r <= i_bank;
    end
    if (access_valid_r) begin
      read_addr_r <= access_addr_r;
    end
  end

  // Decode the bank a cycle early so each select bit gates one bank's data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_select_r <= '0;
    end else begin
      read_select_r <= '0;
      if (access_valid_r) begin
        read_select_r[access_bank_r] <= 1'b1;
      end
    end
  end

  // Select the bank's read data
  always_comb begin
    read_code = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      read_code = read_code | (read_select_r[bank] ? i_bank_rdata[bank] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      code_addr_r <= read_addr_r;
      code_r      <= read_code;
    end
  end

  // Correct each codeword against the line address
  for (genvar cw = 0; cw < CW_PER_LINE; cw++) begin : g_dec
    logic [abx_secded_pkg::CHECK_W-1:0] syndrome;

    abx_secded_dec #(
        .ADDR_W(SPAD_LINE_W)
    ) u_dec (
        .i_code         (code_r[cw]),
        .i_addr         (code_addr_r),
        .o_data         (decoded[cw*64+:64]),
        .o_corrected    (corrected[cw]),
        .o_uncorrectable(uncorrectable[cw]),
        .o_syndrome     (syndrome)
    );

    // Drop the syndrome, which nothing here needs
    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;
  end

  always_ff @(posedge i_clk) begin
    if (code_valid_r) begin
      rsp_addr_r          <= code_addr_r;
      rsp_data_r          <= decoded;
      rsp_corrected_r     <= corrected;
      rsp_uncorrectable_r <= uncorrectable;
    end
  end

  // Leave the valid ungated here and gate it at the scratchpad's ports. A gate
  // here put the reset input at the head of the scrubber's path into the bank
  // arbiter's ready and on into the feeder, which missed the clock.
  assign o_valid         = rsp_valid_r;
  assign o_addr          = rsp_addr_r;
  assign o_data          = rsp_data_r;
  assign o_corrected     = rsp_corrected_r;
  assign o_uncorrectable = rsp_uncorrectable_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Select one bank per read
  assert property ($onehot0(read_select_r));
  assert property (read_valid_r == (read_select_r != '0));

  // Answer every read exactly SPAD_RD_LAT cycles later
  assert property (i_accept |-> ##SPAD_RD_LAT o_valid);
  assert property (!i_accept |-> ##SPAD_RD_LAT !o_valid);
  assert property (i_accept |-> ##SPAD_RD_LAT o_addr == $past(i_addr, SPAD_RD_LAT));
`endif

endmodule : abx_spad_rsp
