// Write engine row walker

module abx_wdma_rows
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rb_valid,
    output logic                  o_rb_ready,
    input  rb_t                   i_rb,
    input  job_t    [NUM_CTX-1:0] i_job,
    input  logic    [NUM_CTX-1:0] i_ctx_abort,
    output logic                  o_row_valid,
    input  logic                  i_row_ready,
    output wr_row_t               o_row
);

  typedef enum logic [2:0] {
    SETUP_IDLE   = 3'd0,
    SETUP_FETCH  = 3'd1,
    SETUP_SELECT = 3'd2,
    SETUP_OFFSET = 3'd3,
    SETUP_MUL    = 3'd4,
    SETUP_BASE   = 3'd5,
    SETUP_DONE   = 3'd6,
    SETUP_SUM    = 3'd7
  } setup_e;

  typedef logic [PRODUCT_W-1:0] product_t;

  // Row block queue
  logic                             fifo_valid;
  logic                             fifo_pop;
  rb_t                              fifo_rb;
  logic     [            1:0]       fifo_count;

  // Set-up of the next row block
  setup_e                           setup_r;
  rb_t                              rb_r;
  logic                             drop_r;
  logic     [            1:0]       size_shift_r;
  logic     [  MAX_DBUFS-1:0][15:0] first_row_r;
  logic     [       DESC_W:0]       count_r;
  logic     [           31:0]       ldd_r;
  qid_t                             qid_r;
  logic     [     DESC_W-1:0]       desc_r;
  logic     [           15:0]       rel_r;
  logic     [           63:0]       desc_addr_r;
  product_t                         multiplicand_r;
  product_t                         product_r;
  product_t                         carry_r;
  product_t                         addend;
  logic     [            3:0]       bit_r;
  logic     [           63:0]       base_r;
  logic     [  MAX_DBUFS-1:0]       covers;
  logic     [     DESC_W-1:0]       covers_top;
  logic                             setup_aborted;
  logic                             handoff;

  // Row walk of the current row block
  logic                             walk_r;
  logic                             refresh_r;
  rb_t                              walk_rb_r;
  logic                             walk_drop_r;
  qid_t                             walk_qid_r;
  logic     [    PITCH_W-1:0]       pitch_r;
  logic     [           63:0]       col_off_r;
  logic     [ROW_BYTES_W-1:0]       row_bytes_r;
  logic     [   RB_ROW_W-1:0]       row_r;
  logic     [           15:0]       m_r;
  logic     [     DESC_W-1:0]       cur_desc_r;
  logic     [       DESC_W:0]       walk_count_r;
  logic     [           63:0]       row_addr_r;
  logic                             next_exists_r;
  logic     [           15:0]       next_first_r;
  logic     [           63:0]       next_addr_r;
  logic                             packed_r;
  logic                             next_jumps;
  logic                             walk_aborted;
  logic                             emit;
  logic                             emit_end;
  logic                             last_row;
  logic                             row_valid_r;
  wr_row_t                          row_out_r;

  abx_fifo #(
      .WIDTH($bits(rb_t)),
      .DEPTH(2)
  ) u_rb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rb_valid),
      .o_ready(o_rb_ready),
      .i_data (i_rb),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (fifo_rb),
      .o_count(fifo_count)
  );

  assign fifo_pop = setup_r == SETUP_IDLE && fifo_valid;
  assign setup_aborted = i_ctx_abort[rb_r.ctx];

  // Descriptors that start at or before the block's first row
  for (genvar d = 0; d < MAX_DBUFS; d++) begin : g_covers
    assign covers[d] = (DESC_W + 1)'(d) < count_r && first_row_r[d] <= rb_r.m0;
  end

  // Take the last covering descriptor, the list is in row order
  always_comb begin
    covers_top = '0;
    for (int d = 0; d < MAX_DBUFS; d++) begin
      if (covers[d]) begin
        covers_top = DESC_W'(d);
      end
    end
  end

  // Find the first row's address: descriptor, rows into it, times the pitch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= SETUP_IDLE;
    end else begin
      case (setup_r)
        SETUP_IDLE: begin
          if (fifo_valid) begin
            setup_r <= SETUP_FETCH;
          end
        end
        SETUP_FETCH: setup_r <= setup_aborted ? SETUP_DONE : SETUP_SELECT;
        SETUP_SELECT: setup_r <= setup_aborted ? SETUP_DONE : SETUP_OFFSET;
        SETUP_OFFSET: setup_r <= setup_aborted ? SETUP_DONE : SETUP_MUL;
        SETUP_MUL: begin
          if (setup_aborted) begin
            setup_r <= SETUP_DONE;
          end else if (bit_r == 4'd0) begin
            setup_r <= SETUP_SUM;
          end
        end
        SETUP_SUM: setup_r <= SETUP_BASE;
        SETUP_BASE: setup_r <= SETUP_DONE;
        SETUP_DONE: begin
          if (handoff) begin
            setup_r <= SETUP_IDLE;
          end
        end
        default: setup_r <= SETUP_IDLE;
      endcase
    end
  end

  // Multiply in carry-save form, one bit of the row count a cycle, so that no
  // carry runs the width of the product until the sum step
  assign addend = rel_r[15] ? multiplicand_r : '0;

  always_ff @(posedge i_clk) begin
    case (setup_r)
      SETUP_IDLE: begin
        rb_r <= fifo_rb;
      end
      SETUP_FETCH: begin
        for (int d = 0; d < MAX_DBUFS; d++) begin
          first_row_r[d] <= i_job[rb_r.ctx].dbuf[d].first_row;
        end
        count_r <= i_job[rb_r.ctx].dbuf_count;
        ldd_r <= i_job[rb_r.ctx].cmd.ldd;
        qid_r <= i_job[rb_r.ctx].qid;
        size_shift_r <= out_bytes(rb_r.out_fmt) == 3'd1 ? 2'd0 : 2'd2;
      end
      SETUP_SELECT: begin
        desc_r <= covers_top;
        rel_r  <= rb_r.m0 - first_row_r[covers_top];
      end
      SETUP_OFFSET: begin
        desc_addr_r <= i_job[rb_r.ctx].dbuf[desc_r].addr;
        multiplicand_r <= PRODUCT_W'({ldd_r, 2'b00} >> (2'd2 - size_shift_r));
        product_r <= '0;
        carry_r <= '0;
      end
      SETUP_MUL: begin
        product_r <= (product_r << 1) ^ (carry_r << 1) ^ addend;
        carry_r <= (((product_r << 1) & (carry_r << 1)) | ((product_r << 1) & addend)
                    | ((carry_r << 1) & addend)) << 1;
        rel_r <= rel_r << 1;
      end
      SETUP_SUM: begin
        product_r <= product_r + carry_r;
      end
      SETUP_BASE: begin
        base_r <= desc_addr_r + 64'(product_r);
      end
      default: begin
      end
    endcase
  end

  // Multiply step count and abort flag of the setup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_r  <= '0;
      drop_r <= 1'b0;
    end else begin
      if (setup_r == SETUP_OFFSET) begin
        bit_r <= 4'd15;
      end else if (setup_r == SETUP_MUL) begin
        bit_r <= bit_r - 1'b1;
      end
      if (setup_r == SETUP_IDLE) begin
        drop_r <= 1'b0;
      end else if (setup_r != SETUP_DONE && setup_aborted) begin
        drop_r <= 1'b1;
      end
    end
  end

  // Start the walk when the previous block has handed out its last row
  assign handoff = setup_r == SETUP_DONE && !walk_r;

  assign walk_aborted = i_ctx_abort[walk_rb_r.ctx];
  assign last_row = row_r == RB_ROW_W'(walk_rb_r.rows - 1'b1);
  assign emit = walk_r && !refresh_r && (!row_valid_r || i_row_ready);
  assign emit_end = emit && (walk_drop_r || walk_aborted);
  assign next_jumps = next_exists_r && m_r + 16'd1 == next_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      refresh_r <= 1'b0;
      row_valid_r <= 1'b0;
    end else begin
      if (handoff) begin
        walk_r <= 1'b1;
        refresh_r <= 1'b1;
      end else if (emit && (emit_end || last_row)) begin
        walk_r <= 1'b0;
      end else if (refresh_r) begin
        refresh_r <= 1'b0;
      end else if (emit && next_jumps) begin
        // Look up the descriptor after the one just entered
        refresh_r <= 1'b1;
      end

      if (emit) begin
        row_valid_r <= 1'b1;
      end else if (i_row_ready) begin
        row_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      walk_rb_r <= rb_r;
      walk_drop_r <= drop_r;
      walk_qid_r <= qid_r;
      pitch_r <= PITCH_W'({ldd_r, 2'b00} >> (2'd2 - size_shift_r));
      col_off_r <= 64'({rb_r.n0, 2'b00} >> (2'd2 - size_shift_r));
      row_bytes_r <= ROW_BYTES_W'({rb_r.cols, 2'b00} >> (2'd2 - size_shift_r));
      row_r <= '0;
      m_r <= rb_r.m0;
      cur_desc_r <= desc_r;
      walk_count_r <= count_r;
      row_addr_r <= base_r;
      // Rows follow each other in memory when the pitch equals the row length
      packed_r <= ldd_r == 32'(rb_r.cols);
    end else if (refresh_r) begin
      next_exists_r <= (DESC_W + 1)'(cur_desc_r) + 1'b1 < walk_count_r;
      next_first_r  <= i_job[walk_rb_r.ctx].dbuf[cur_desc_r+1'b1].first_row;
      next_addr_r   <= i_job[walk_rb_r.ctx].dbuf[cur_desc_r+1'b1].addr;
    end else if (emit) begin
      row_r <= row_r + 1'b1;
      m_r   <= m_r + 16'd1;
      // Rows of one descriptor follow each other, a new one starts at its base
      if (next_jumps) begin
        row_addr_r <= next_addr_r;
        cur_desc_r <= cur_desc_r + 1'b1;
      end else begin
        row_addr_r <= row_addr_r + 64'(pitch_r);
      end
    end

    if (emit) begin
      row_out_r.end_only <= emit_end;
      row_out_r.ctx <= walk_rb_r.ctx;
      row_out_r.qid <= walk_qid_r;
      row_out_r.slot <= walk_rb_r.slot;
      row_out_r.row <= row_r;
      row_out_r.addr <= row_addr_r + col_off_r;
      row_out_r.row_bytes <= row_bytes_r;
      row_out_r.joins_next <= packed_r && !emit_end && !last_row && !next_jumps;
      row_out_r.rb_last <= emit_end || last_row;
      row_out_r.job_last <= walk_rb_r.job_last && !emit_end;
    end
  end

  assign o_row_valid = row_valid_r;
  assign o_row = row_out_r;

  logic unused;
  assign unused = ^{fifo_count, rb_r.n0, rb_r.rows, rb_r.slot, rb_r.job_last,
                    walk_rb_r.m0, walk_rb_r.n0, walk_rb_r.cols, walk_rb_r.out_fmt};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rb_valid && !o_rb_ready |=> i_rb_valid && $stable(
      i_rb
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rb_valid && o_rb_ready |-> i_rb.rows != '0 && i_rb.cols != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_r == SETUP_SELECT && !setup_aborted |-> covers[0]);
`endif

endmodule
