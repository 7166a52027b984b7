// Scratchpad

module abx_spad
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_spad_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic    [SP_PORTS-1:0] i_req_valid,
    output logic    [SP_PORTS-1:0] o_req_ready,
    input  sp_req_t [SP_PORTS-1:0] i_req,
    output logic    [SP_PORTS-1:0] o_rsp_valid,
    output sp_rsp_t [SP_PORTS-1:0] o_rsp,
    input  logic                   i_scrub_en,
    input  logic    [        23:0] i_scrub_interval,
    output logic                   o_scrub_pass,
    output logic                   o_scrub_corr,
    output logic                   o_scrub_uncorr,
    output logic                   o_ecc_corr,
    output logic                   o_ecc_uncorr,
    output logic                   o_ready
);

  localparam bank_index_t LAST_INDEX = bank_index_t'(BANK_LINES - 1);

  // Zero clear after reset
  logic                               clear_r;
  bank_index_t                        clear_index_r;
  logic                               ready_r;

  // Requests of every requester, ports first
  logic        [            REQS-1:0] valid;
  line_addr_t  [            REQS-1:0] addr;
  logic        [            REQS-1:0] we;
  cw_mask_t    [            REQS-1:0] cw_en;
  code_line_t  [            REQS-1:0] code;
  bank_t       [            REQS-1:0] bank;
  bank_index_t [            REQS-1:0] index;
  logic        [            REQS-1:0] block;
  logic        [            REQS-1:0] ready;
  logic        [            REQS-1:0] grant;

  // Scrubber
  logic                               scrub_valid;
  line_addr_t                         scrub_addr;
  logic                               wb_valid;
  bank_t                              wb_bank;
  bank_index_t                        wb_index;
  cw_mask_t                           wb_cw_en;
  code_line_t                         wb_code;
  logic        [       NUM_BANKS-1:0] hold;

  // Banks
  bank_req_t   [       NUM_BANKS-1:0] bank_req;
  code_line_t  [       NUM_BANKS-1:0] bank_rdata;

  // Read returns
  logic        [            REQS-1:0] rsp_valid;
  line_addr_t  [            REQS-1:0] rsp_addr;
  line_t       [            REQS-1:0] rsp_data;
  cw_mask_t    [            REQS-1:0] rsp_corrected;
  cw_mask_t    [            REQS-1:0] rsp_uncorrectable;
  logic        [REQS*CW_PER_LINE-1:0] corr_events;
  logic        [REQS*CW_PER_LINE-1:0] uncorr_events;

  // Write zeros to one row of every bank a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r       <= 1'b1;
      clear_index_r <= '0;
      ready_r       <= 1'b0;
    end else if (clear_r) begin
      clear_index_r <= clear_index_r + 1'b1;
      if (clear_index_r == LAST_INDEX) begin
        clear_r <= 1'b0;
        ready_r <= 1'b1;
      end
    end
  end

  // Gather the port requests
  for (genvar port = 0; port < SP_PORTS; port++) begin : g_port
    assign valid[port] = i_req_valid[port];
    assign addr[port]  = i_req[port].addr;
    assign we[port]    = i_req[port].we;
    assign cw_en[port] = i_req[port].cw_en;

    abx_spad_enc u_enc (
        .i_data(i_req[port].wdata),
        .i_addr(i_req[port].addr),
        .o_code(code[port])
    );
  end

  // Add the scrubber, which only reads through the arbiter
  assign valid[SCRUB] = scrub_valid;
  assign addr[SCRUB]  = scrub_addr;
  assign we[SCRUB]    = 1'b0;
  assign cw_en[SCRUB] = '0;
  assign code[SCRUB]  = '0;

  // Keep writes out of held banks and everything out of a write-back bank
  for (genvar req = 0; req < REQS; req++) begin : g_req
    assign bank[req]  = bank_of(addr[req]);
    assign index[req] = index_of(addr[req]);

    if (req == SCRUB) begin : g_scrub_block
      assign block[req] = hold[bank[req]] || wb_valid;
    end else begin : g_port_block
      assign block[req] = (we[req] && hold[bank[req]]) || (wb_valid && wb_bank == bank[req]);
    end
  end

  abx_spad_arb u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(ready_r),
      .i_valid (valid),
      .i_bank  (bank),
      .i_block (block),
      .o_ready (ready),
      .o_grant (grant)
  );

  abx_spad_xbar u_xbar (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid),
      .i_grant      (grant),
      .i_bank       (bank),
      .i_index      (index),
      .i_we         (we),
      .i_cw_en      (cw_en),
      .i_code       (code),
      .i_wb_valid   (wb_valid),
      .i_wb_bank    (wb_bank),
      .i_wb_index   (wb_index),
      .i_wb_cw_en   (wb_cw_en),
      .i_wb_code    (wb_code),
      .i_clear      (clear_r),
      .i_clear_index(clear_index_r),
      .o_bank_req   (bank_req)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    abx_spad_bank u_bank (
        .i_clk  (i_clk),
        .i_req  (bank_req[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Return and decode the reads of each requester
  for (genvar req = 0; req < REQS; req++) begin : g_rsp
    abx_spad_rsp u_rsp (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_accept       (grant[req] && !we[req]),
        .i_addr         (addr[req]),
        .i_bank         (bank[req]),
        .i_bank_rdata   (bank_rdata),
        .o_valid        (rsp_valid[req]),
        .o_addr         (rsp_addr[req]),
        .o_data         (rsp_data[req]),
        .o_corrected    (rsp_corrected[req]),
        .o_uncorrectable(rsp_uncorrectable[req])
    );

    assign corr_events[req*CW_PER_LINE+:CW_PER_LINE] = rsp_valid[req] ? rsp_corrected[req] : '0;
    assign uncorr_events[req*CW_PER_LINE+:CW_PER_LINE] =
        rsp_valid[req] ? rsp_uncorrectable[req] : '0;
  end

  abx_spad_scrub u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (ready_r),
      .i_scrub_en     (i_scrub_en),
      .i_interval     (i_scrub_interval),
      .o_valid        (scrub_valid),
      .o_addr         (scrub_addr),
      .i_grant        (grant[SCRUB]),
      .i_rsp_valid    (rsp_valid[SCRUB]),
      .i_rsp_addr     (rsp_addr[SCRUB]),
      .i_rsp_data     (rsp_data[SCRUB]),
      .i_rsp_corrected(rsp_corrected[SCRUB]),
      .o_wb_valid     (wb_valid),
      .o_wb_bank      (wb_bank),
      .o_wb_index     (wb_index),
      .o_wb_cw_en     (wb_cw_en),
      .o_wb_code      (wb_code),
      .o_hold         (hold),
      .o_pass         (o_scrub_pass)
  );

  // Count corrected and uncorrectable codewords
  abx_spad_event #(
      .EVENTS(REQS * CW_PER_LINE)
  ) u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(corr_events),
      .o_pulse(o_ecc_corr)
  );

  abx_spad_event #(
      .EVENTS(REQS * CW_PER_LINE)
  ) u_uncorr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(uncorr_events),
      .o_pulse(o_ecc_uncorr)
  );

  // Count the scrubber's own findings apart
  abx_spad_event #(
      .EVENTS(CW_PER_LINE)
  ) u_scrub_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(corr_events[SCRUB*CW_PER_LINE+:CW_PER_LINE]),
      .o_pulse(o_scrub_corr)
  );

  abx_spad_event #(
      .EVENTS(CW_PER_LINE)
  ) u_scrub_uncorr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(uncorr_events[SCRUB*CW_PER_LINE+:CW_PER_LINE]),
      .o_pulse(o_scrub_uncorr)
  );

  assign o_ready = ready_r && i_rst_n;

  // Drive the ports
  for (genvar port = 0; port < SP_PORTS; port++) begin : g_out
    assign o_req_ready[port]     = ready[port] && i_rst_n;
    assign o_rsp_valid[port]     = rsp_valid[port] && i_rst_n;
    assign o_rsp[port].rdata     = rsp_data[port];
    assign o_rsp[port].corrected = rsp_corrected[port] != '0;
    assign o_rsp[port].poison    = rsp_uncorrectable[port] != '0;
  end

  // The scrubber acts on its grant only
  logic unused_scrub;
  assign unused_scrub = ready[SCRUB];

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar port = 0; port < SP_PORTS; port++) begin : g_check
    // Hold each request stable until it is taken
    assert property (i_req_valid[port] && !o_req_ready[port] |=> i_req_valid[port] && $stable(
        i_req[port]
    ));

    // Accept nothing before the clear is done
    assert property (!ready_r |-> !o_req_ready[port]);

    // Answer reads after a fixed latency and in order
    assert property (i_req_valid[port] && o_req_ready[port] && !i_req[port].we
                     |-> ##SPAD_RD_LAT o_rsp_valid[port]);
    assert property (!(i_req_valid[port] && o_req_ready[port] && !i_req[port].we)
                     |-> ##SPAD_RD_LAT !o_rsp_valid[port]);
    assert property (o_rsp_valid[port] |-> rsp_addr[port] == $past(i_req[port].addr, SPAD_RD_LAT));
  end

  // Let no other write into a bank between a scrub read and its write-back
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hold_check
    for (genvar req = 0; req < REQS; req++) begin : g_req
      assert property (hold[b] |-> !(grant[req] && we[req] && bank[req] == bank_t'(b)));
      assert property (wb_valid && wb_bank == bank_t'(b)
                       |-> !(grant[req] && bank[req] == bank_t'(b)));
    end
  end

  // Finish the clear in one pass over the bank rows
  assert property ($rose(ready_r) |-> $past(clear_r) && $past(clear_index_r) == LAST_INDEX);
`endif

endmodule : abx_spad
