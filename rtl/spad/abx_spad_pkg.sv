// Scratchpad types and bank hash

package abx_spad_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Requesters: the ports in sp_port_e order, then the scrubber
  localparam int unsigned REQS = SP_PORTS + 1;
  localparam int unsigned SCRUB = SP_PORTS;

  // A request that has waited AGE_LIMIT cycles is served ahead of every
  // younger one. An urgent port then loses at most one cycle to each urgent
  // port of lower index and SPAD_RD_LAT cycles to one scrubber hold and its
  // write-back, which gives WAIT_MAX.
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned WAIT_MAX = AGE_LIMIT + SPAD_RD_LAT + SP_PORTS - 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);

  // Cycles after a scrub read in which no other write may enter its bank
  localparam int unsigned HOLD_CYCLES = SPAD_RD_LAT - 1;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_LINE_W-1:0] bank_index_t;
  typedef logic [CW_PER_LINE-1:0] cw_mask_t;
  typedef logic [CW_PER_LINE-1:0][CW_W-1:0] code_line_t;

  // One access of a bank, as held in the bank register
  typedef struct packed {
    logic        valid;
    logic        we;
    cw_mask_t    cw_en;
    bank_index_t index;
    code_line_t  code;
  } bank_req_t;

  // Fold an address into bank width by XOR of its chunks
  function automatic bank_t fold(input line_addr_t addr);
    bank_t folded;
    folded = '0;
    for (int unsigned shift = 0; shift < SPAD_LINE_W; shift += BANK_W) begin
      folded = folded ^ bank_t'(addr >> shift);
    end
    return folded;
  endfunction

  // Bank of a line, so every power-of-two stride walks all banks
  function automatic bank_t bank_of(input line_addr_t addr);
    return fold(addr);
  endfunction

  // Row of a line inside its bank
  function automatic bank_index_t index_of(input line_addr_t addr);
    return bank_index_t'(addr >> BANK_W);
  endfunction

  // Line held at one row of one bank, the inverse of the hash
  function automatic line_addr_t line_of(input bank_t bank, input bank_index_t index);
    line_addr_t upper;
    upper = line_addr_t'(index) << BANK_W;
    return upper | line_addr_t'(bank_t'(bank ^ fold(upper)));
  endfunction

endpackage : abx_spad_pkg
