// B row sums for the check column

module abx_feed_bsum
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
  import abx_feed_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  fmt_in_e                       i_fmt,
    input  logic    [ARRAY_COLS-1:0][7:0] i_b,
    output bsum_t                         o_bsum
);

  localparam int unsigned LEVELS = $clog2(ARRAY_COLS);

  typedef logic signed [BSUM_W-1:0] sum_t;

  sum_t lo_nxt[ARRAY_COLS];
  sum_t hi_nxt[ARRAY_COLS];

  // Decode each column into its low and high lane values
  always_comb begin
    for (int c = 0; c < ARRAY_COLS; c++) begin
      lo_nxt[c] = '0;
      hi_nxt[c] = '0;
      unique case (i_fmt)
        FMT_INT8: lo_nxt[c] = BSUM_W'($signed(i_b[c]));
        FMT_INT4: begin
          lo_nxt[c] = BSUM_W'($signed(i_b[c][3:0]));
          hi_nxt[c] = BSUM_W'($signed(i_b[c][7:4]));
        end
        FMT_E4M3: begin
          if (FP_ENABLE) begin
            lo_nxt[c] = BSUM_W'(e4m3_value(i_b[c]));
          end
        end
        default: begin
          if (FP_ENABLE) begin
            lo_nxt[c] = BSUM_W'(e2m1_value(i_b[c][3:0]));
            hi_nxt[c] = BSUM_W'(e2m1_value(i_b[c][7:4]));
          end
        end
      endcase
    end
  end

  // Adder tree with a register after the decode and after every level
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = ARRAY_COLS >> level;
    sum_t lo[NODES];
    sum_t hi[NODES];
    sum_t lo_in[NODES];
    sum_t hi_in[NODES];

    for (genvar i = 0; i < NODES; i++) begin : g_node
      if (level == 0) begin : g_leaf
        assign lo_in[i] = lo_nxt[i];
        assign hi_in[i] = hi_nxt[i];
      end else begin : g_add
        assign lo_in[i] = g_level[level-1].lo[2*i] + g_level[level-1].lo[2*i+1];
        assign hi_in[i] = g_level[level-1].hi[2*i] + g_level[level-1].hi[2*i+1];
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          lo[i] <= '0;
          hi[i] <= '0;
        end else begin
          lo[i] <= lo_in[i];
          hi[i] <= hi_in[i];
        end
      end
    end
  end

  assign o_bsum.sum_lo = g_level[LEVELS].lo[0];
  assign o_bsum.sum_hi = g_level[LEVELS].hi[0];
  assign o_bsum.parity = ^{g_level[LEVELS].hi[0], g_level[LEVELS].lo[0]};

endmodule
