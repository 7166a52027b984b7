// MAC array

module abx_array
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  a_op_t  [ARRAY_ROWS-1:0]       i_a,
  input  b_op_t  [ARRAY_COLS-1:0]       i_b,
  input  bsum_t                         i_bsum,
  output drain_t [ARRAY_ROWS-1:0]       o_drain,
  output chk_t   [ARRAY_ROWS-1:0]       o_chk,
  output arr_err_t                      o_err
);

  assign o_drain = '0;
  assign o_chk = '0;
  assign o_err = '0;

endmodule
