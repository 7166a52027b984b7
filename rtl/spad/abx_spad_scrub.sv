// Scratchpad scrubber

// Reads every line in address order and writes back the codewords that were
// corrected. Uncorrectable codewords are left as they are so that their
// poison stays visible. A scrub read holds its bank against every other write
// until its write-back has entered the bank, so no newer data is overwritten.
module abx_spad_scrub
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_enable,
    input logic                        i_scrub_en,
    input logic [SCRUB_INTERVAL_W-1:0] i_interval,

    // Read request
    output logic       o_valid,
    output line_addr_t o_addr,
    input  logic       i_grant,

    // Decoded read data
    input logic       i_rsp_valid,
    input line_addr_t i_rsp_addr,
    input line_t      i_rsp_data,
    input cw_mask_t   i_rsp_corrected,

    // Write-back, which takes its bank unconditionally
    output logic        o_wb_valid,
    output bank_t       o_wb_bank,
    output bank_index_t o_wb_index,
    output cw_mask_t    o_wb_cw_en,
    output code_line_t  o_wb_code,

    // Banks closed to other writes
    output logic [NUM_BANKS-1:0] o_hold,
    output logic                 o_pass
);

  localparam line_addr_t LAST_LINE = line_addr_t'(SPAD_LINES - 1);

  line_addr_t                        position_r;
  logic       [SCRUB_INTERVAL_W-1:0] since_r;
  logic                              pass_r;
  bank_t                             read_bank;

  assign read_bank = bank_of(position_r);

  // Request the next line once the interval has passed
  assign o_valid = i_enable && i_scrub_en && since_r >= i_interval;
  assign o_addr = position_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      since_r    <= '0;
    end else if (i_grant) begin
      position_r <= position_r + 1'b1;
      since_r    <= SCRUB_INTERVAL_W'(1);
    end else if (since_r != '1) begin
      since_r <= since_r + 1'b1;
    end
  end

  // Hold the bank of each scrub read until its write-back slot
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hold
    logic [HOLD_W-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= '0;
      end else if (i_grant && read_bank == bank_t'(bank)) begin
        hold_r <= HOLD_W'(HOLD_CYCLES);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end

    assign o_hold[bank] = hold_r != '0;
  end

  // Write corrected codewords back
  abx_spad_enc u_wb_enc (
      .i_data(i_rsp_data),
      .i_addr(i_rsp_addr),
      .o_code(o_wb_code)
  );

  assign o_wb_valid = i_rsp_valid && i_rsp_corrected != '0;
  assign o_wb_bank  = bank_of(i_rsp_addr);
  assign o_wb_index = index_of(i_rsp_addr);
  assign o_wb_cw_en = i_rsp_corrected;

  // Mark the end of a sweep when its last line has been checked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= 1'b0;
    end else begin
      pass_r <= i_rsp_valid && i_rsp_addr == LAST_LINE;
    end
  end

  assign o_pass = pass_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Issue reads only into free banks and never beside a write-back
  assert property (i_grant |-> o_valid && !o_hold[read_bank] && !o_wb_valid);

  // Write back exactly SPAD_RD_LAT cycles after the read
  assert property (o_wb_valid |-> $past(i_grant, SPAD_RD_LAT));
  assert property (o_wb_valid |-> $past(read_bank, SPAD_RD_LAT) == o_wb_bank);

  // Keep each bank held until its write-back slot
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    assert property (i_grant && read_bank == bank_t'(bank)
                     |=> o_hold[bank] [* HOLD_CYCLES] ##1 !o_hold[bank]);
  end
`endif

endmodule : abx_spad_scrub
