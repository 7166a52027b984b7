// Scratchpad request crossbar

// Requests are registered beside their ports and the bank choices beside the
// banks, and each bank selects from the port registers in the next cycle. The
// arbiter therefore ends at a few select flops instead of fanning its grants
// out across the bank array in the same cycle.
module abx_spad_xbar
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests and grants
    input logic        [REQS-1:0] i_valid,
    input logic        [REQS-1:0] i_grant,
    input bank_t       [REQS-1:0] i_bank,
    input bank_index_t [REQS-1:0] i_index,
    input logic        [REQS-1:0] i_we,
    input cw_mask_t    [REQS-1:0] i_cw_en,
    input code_line_t  [REQS-1:0] i_code,

    // Scrubber write-back, ahead of every requester
    input logic        i_wb_valid,
    input bank_t       i_wb_bank,
    input bank_index_t i_wb_index,
    input cw_mask_t    i_wb_cw_en,
    input code_line_t  i_wb_code,

    // Zero clear of one row in every bank
    input logic        i_clear,
    input bank_index_t i_clear_index,

    // Bank accesses, one cycle after the grant
    output bank_req_t [NUM_BANKS-1:0] o_bank_req
);

  // Sources of a bank access: the requesters, the write-back and the clear
  localparam int unsigned WB = REQS;
  localparam int unsigned CLEAR = REQS + 1;
  localparam int unsigned SOURCES = REQS + 2;

  logic        [CLEAR-1:0] we_r;
  cw_mask_t    [CLEAR-1:0] cw_en_r;
  bank_index_t [CLEAR-1:0] index_r;
  code_line_t  [CLEAR-1:0] code_r;
  bank_index_t             clear_index_r;

  // Register each request beside its port, granted or not, so that the
  // grant only has to reach the bank selects
  for (genvar req = 0; req < REQS; req++) begin : g_req
    always_ff @(posedge i_clk) begin
      if (i_valid[req]) begin
        we_r[req]    <= i_we[req];
        cw_en_r[req] <= i_cw_en[req];
        index_r[req] <= i_index[req];
        code_r[req]  <= i_code[req];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_valid) begin
      we_r[WB]    <= 1'b1;
      cw_en_r[WB] <= i_wb_cw_en;
      index_r[WB] <= i_wb_index;
      code_r[WB]  <= i_wb_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      clear_index_r <= i_clear_index;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic       [SOURCES-1:0] select;
    logic       [SOURCES-1:0] select_r;
    bank_req_t                picked;
    code_line_t               clear_code;

    // Choose the bank's source
    for (genvar req = 0; req < REQS; req++) begin : g_select
      assign select[req] = i_grant[req] && i_bank[req] == bank_t'(bank);
    end
    assign select[WB] = i_wb_valid && i_wb_bank == bank_t'(bank);
    assign select[CLEAR] = i_clear;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        select_r <= '0;
      end else begin
        select_r <= select;
      end
    end

    // Merge the selected source
    always_comb begin
      picked       = '0;
      picked.valid = select_r != '0;
      for (int unsigned source = 0; source < CLEAR; source++) begin
        if (select_r[source]) begin
          picked.we    = picked.we | we_r[source];
          picked.cw_en = picked.cw_en | cw_en_r[source];
          picked.index = picked.index | index_r[source];
          picked.code  = picked.code | code_r[source];
        end
      end
      if (select_r[CLEAR]) begin
        picked.we    = 1'b1;
        picked.cw_en = '1;
        picked.index = picked.index | clear_index_r;
        picked.code  = picked.code | clear_code;
      end
    end

    // Encode zero data for the row being cleared
    abx_spad_enc u_clear_enc (
        .i_data(line_t'(0)),
        .i_addr(line_of(bank_t'(bank), clear_index_r)),
        .o_code(clear_code)
    );

    assign o_bank_req[bank] = picked;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Serve one access per bank and cycle, and none beside the clear
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    assert property ($onehot0(g_bank[bank].select));
    assert property (i_clear |-> g_bank[bank].select[CLEAR-1:0] == '0);
  end
`endif

endmodule : abx_spad_xbar
