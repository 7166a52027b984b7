// MAC array

module abx_array
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_array_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  a_op_t    [ARRAY_ROWS-1:0]                   i_a,
    input  b_op_t    [ARRAY_COLS-1:0]                   i_b,
    input  bsum_t                                       i_bsum,
    output drain_t   [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0] o_drain,
    output chk_t     [ARRAY_ROWS-1:0]                   o_chk,
    output arr_err_t                                    o_err
);

  localparam int unsigned DRAIN_LEVELS = or_tree_levels(HALF_COLS);
  localparam int unsigned SEQS = 1 << PASS_SEQ_W;
  localparam int unsigned CHECKS = ARRAY_ROWS + ARRAY_COLS + 1;
  localparam int unsigned SEQ_W = PASS_SEQ_W;

  // Operand chains, index c feeds column c and index ARRAY_COLS the check column
  a_op_t                a_link        [  ARRAY_ROWS] [ARRAY_COLS+1];
  b_op_t                b_link        [ARRAY_ROWS+1] [  ARRAY_COLS];
  bsum_t                bsum_link     [ARRAY_ROWS+1];
  a_op_t                a_edge        [  ARRAY_ROWS];
  chk_t                 chk_cell      [  ARRAY_ROWS];

  // Parity checks where the chains leave the array
  logic     [ SEQS-1:0] check_mask_nxt[      CHECKS];
  logic     [ SEQS-1:0] check_mask_r  [      CHECKS];
  logic     [ SEQS-1:0] check_merged;
  logic     [ SEQS-1:0] pending_r;
  logic     [ SEQS-1:0] pending_pick;
  logic     [SEQ_W-1:0] pending_seq;
  arr_err_t             err_r;

  assign bsum_link[0] = i_bsum;

  for (genvar c = 0; c < ARRAY_COLS; c++) begin : g_top
    assign b_link[0][c] = i_b[c];
  end

  for (genvar r = 0; r < ARRAY_ROWS; r++) begin : g_row
    logic [DRAIN_W-1:0] cell_drain[ARRAY_COLS];

    assign a_link[r][0] = i_a[r];

    // MAC cells
    for (genvar c = 0; c < ARRAY_COLS; c++) begin : g_col
      abx_array_cell u_cell (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_a    (a_link[r][c]),
          .i_b    (b_link[r][c]),
          .o_a    (a_link[r][c+1]),
          .o_b    (b_link[r+1][c]),
          .o_drain(cell_drain[c])
      );
    end

    // Check column cell
    abx_array_chk u_chk (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_a    (a_link[r][ARRAY_COLS]),
        .i_bsum (bsum_link[r]),
        .o_a    (a_edge[r]),
        .o_bsum (bsum_link[r+1]),
        .o_chk  (chk_cell[r])
    );

    // Merge the drains of each half row
    for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_half
      logic [DRAIN_W-1:0] half_drain[HALF_COLS];
      logic [DRAIN_W-1:0] half_out;

      for (genvar c = 0; c < HALF_COLS; c++) begin : g_col
        assign half_drain[c] = cell_drain[h*HALF_COLS+c];
      end

      abx_array_drain #(
          .N    (HALF_COLS),
          .WIDTH(DRAIN_W)
      ) u_drain (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_data (half_drain),
          .o_data (half_out)
      );

      assign o_drain[r][h].valid     = half_out[DRAIN_W-1];
      assign o_drain[r][h].pass_last = half_out[DRAIN_W-2];
      assign o_drain[r][h].pass_seq  = half_out[ACC_W+:PASS_SEQ_W];
      assign o_drain[r][h].data      = CELL_ACC_W'($signed(half_out[ACC_W-1:0]));
    end

    // Delay the check value to follow the row's last column
    if (DRAIN_LEVELS > 1) begin : g_chk_delay
      chk_t chk_delay_r[DRAIN_LEVELS-1];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          chk_delay_r <= '{default: '0};
        end else begin
          chk_delay_r[0] <= chk_cell[r];
          for (int i = 1; i < DRAIN_LEVELS - 1; i++) begin
            chk_delay_r[i] <= chk_delay_r[i-1];
          end
        end
      end

      assign o_chk[r] = chk_delay_r[DRAIN_LEVELS-2];
    end else begin : g_chk_direct
      assign o_chk[r] = chk_cell[r];
    end

    // Check A data and control at the right edge
    logic            a_data_bad;
    logic            a_ctrl_bad;
    logic [SEQS-1:0] a_data_mask;
    logic [SEQS-1:0] a_ctrl_mask;

    assign a_data_bad = ^{a_edge[r].data, a_edge[r].parity};
    assign a_ctrl_bad = ^a_edge[r].ctrl;
    assign a_data_mask = a_data_bad ? seq_mask(a_edge[r].ctrl.pass_seq, 1'b0) : '0;
    assign a_ctrl_mask = a_ctrl_bad ? seq_mask(a_edge[r].ctrl.pass_seq, 1'b1) : '0;
    assign check_mask_nxt[r] = a_data_mask | a_ctrl_mask;
  end

  // Check B data at the bottom, charged to the pass in the bottom cell
  for (genvar c = 0; c < ARRAY_COLS; c++) begin : g_bottom
    logic                  b_data_bad;
    logic [PASS_SEQ_W-1:0] b_seq;

    assign b_data_bad = ^{b_link[ARRAY_ROWS][c].data, b_link[ARRAY_ROWS][c].parity};
    assign b_seq = a_link[ARRAY_ROWS-1][c+1].ctrl.pass_seq;
    assign check_mask_nxt[ARRAY_ROWS+c] = b_data_bad ? seq_mask(b_seq, 1'b0) : '0;
  end

  // Check the B row sums at the bottom of the check column
  logic                  bsum_bad;
  logic [PASS_SEQ_W-1:0] bsum_seq;

  assign bsum_bad = ^bsum_link[ARRAY_ROWS];
  assign bsum_seq = a_edge[ARRAY_ROWS-1].ctrl.pass_seq;
  assign check_mask_nxt[CHECKS-1] = bsum_bad ? seq_mask(bsum_seq, 1'b0) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_mask_r <= '{default: '0};
    end else begin
      check_mask_r <= check_mask_nxt;
    end
  end

  // Merge the checks
  abx_array_drain #(
      .N    (CHECKS),
      .WIDTH(SEQS)
  ) u_check_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (check_mask_r),
      .o_data (check_merged)
  );

  // Report one failing pass_seq a cycle
  always_comb begin
    pending_pick = '0;
    pending_seq  = '0;
    for (int s = SEQS - 1; s >= 0; s--) begin
      if (pending_r[s]) begin
        pending_pick = '0;
        pending_pick[s] = 1'b1;
        pending_seq = SEQ_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      err_r     <= '0;
    end else begin
      pending_r      <= (pending_r & ~pending_pick) | check_merged;
      err_r.valid    <= pending_r != '0;
      err_r.pass_seq <= pending_seq;
    end
  end

  assign o_err = err_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A half tree takes one drain a cycle, so drains of a half row must fall one column apart
  for (genvar r = 0; r < ARRAY_ROWS; r++) begin : g_assert_row
    for (genvar h = 0; h < DRAIN_HALVES; h++) begin : g_half
      logic [HALF_COLS-1:0] draining;
      for (genvar c = 0; c < HALF_COLS; c++) begin : g_col
        assign draining[c] = g_row[r].g_half[h].half_drain[c][DRAIN_W-1];
      end
      assert property ($onehot0(draining))
      else $error("abx_array: row %0d half %0d drains two cells in one cycle", r, h);
    end
  end

  assert property (o_err.valid |-> $past(pending_r) != '0);
`endif

endmodule
