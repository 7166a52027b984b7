// Feeder operand skew

module abx_feed_skew
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot before the skew, parity in bit 8
    input op_ctrl_t                       i_ctrl,
    input logic     [ARRAY_ROWS-1:0][8:0] i_a,
    input logic     [ARRAY_COLS-1:0][8:0] i_b,

    // Skewed operands
    output a_op_t [ARRAY_ROWS-1:0] o_a,
    output b_op_t [ARRAY_COLS-1:0] o_b,
    output bsum_t                  o_bsum
);

  localparam int unsigned BSUM_DELAY = ARRAY_COLS + 1 - BSUM_LAT;

  // The control tag is the same for every row, so one chain with a tap
  // per row replaces a chain per row
  op_ctrl_t ctrl_r[ARRAY_ROWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '{default: op_ctrl_t'('0)};
    end else begin
      ctrl_r[0] <= i_ctrl;
      for (int r = 1; r < ARRAY_ROWS; r++) begin
        ctrl_r[r] <= ctrl_r[r-1];
      end
    end
  end

  // Delay row r by r cycles
  for (genvar r = 0; r < ARRAY_ROWS; r++) begin : g_row
    logic [8:0] delay_r[r+1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        delay_r <= '{default: '0};
      end else begin
        delay_r[0] <= i_a[r];
        for (int i = 1; i <= r; i++) begin
          delay_r[i] <= delay_r[i-1];
        end
      end
    end

    assign o_a[r].ctrl   = ctrl_r[r];
    assign o_a[r].data   = delay_r[r][7:0];
    assign o_a[r].parity = delay_r[r][8];
  end

  // Delay column c by c cycles
  for (genvar c = 0; c < ARRAY_COLS; c++) begin : g_col
    logic [8:0] delay_r[c+1];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        delay_r <= '{default: '0};
      end else begin
        delay_r[0] <= i_b[c];
        for (int i = 1; i <= c; i++) begin
          delay_r[i] <= delay_r[i-1];
        end
      end
    end

    assign o_b[c].data   = delay_r[c][7:0];
    assign o_b[c].parity = delay_r[c][8];
  end

  // Sum the B row, then delay it to enter right of the last column
  logic [ARRAY_COLS-1:0][7:0] b_data;
  bsum_t bsum;

  for (genvar c = 0; c < ARRAY_COLS; c++) begin : g_b_data
    assign b_data[c] = i_b[c][7:0];
  end

  abx_feed_bsum u_bsum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_fmt  (i_ctrl.fmt),
      .i_b    (b_data),
      .o_bsum (bsum)
  );

  if (BSUM_DELAY > 0) begin : g_bsum_delay
    bsum_t delay_r[BSUM_DELAY];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        delay_r <= '{default: '0};
      end else begin
        delay_r[0] <= bsum;
        for (int i = 1; i < BSUM_DELAY; i++) begin
          delay_r[i] <= delay_r[i-1];
        end
      end
    end

    assign o_bsum = delay_r[BSUM_DELAY-1];
  end else begin : g_bsum_direct
    assign o_bsum = bsum;
  end

  if (ARRAY_COLS + 1 < BSUM_LAT) begin : g_check
    $error("abx_feed_skew: B row sum pipeline longer than the column skew");
  end

endmodule
