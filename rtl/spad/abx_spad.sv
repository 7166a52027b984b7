// Scratchpad

module abx_spad
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic    [SP_PORTS-1:0]        i_req_valid,
  output logic    [SP_PORTS-1:0]        o_req_ready,
  input  sp_req_t [SP_PORTS-1:0]        i_req,
  output logic    [SP_PORTS-1:0]        o_rsp_valid,
  output sp_rsp_t [SP_PORTS-1:0]        o_rsp,
  input  logic                          i_scrub_en,
  input  logic [15:0]                   i_scrub_interval,
  output logic                          o_scrub_pass,
  output logic                          o_ecc_corr,
  output logic                          o_ecc_uncorr
);

  assign o_req_ready = '0;
  assign o_rsp_valid = '0;
  assign o_rsp = '0;
  assign o_scrub_pass = '0;
  assign o_ecc_corr = '0;
  assign o_ecc_uncorr = '0;

endmodule
