// D descriptor row counter

module abx_ring_rows
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic [          NUM_CTX-1:0]                      i_req,
    input  job_t [          NUM_CTX-1:0]                      i_job,
    input  logic [          NUM_CTX-1:0][MAX_DBUFS-1:0][31:0] i_dbuf_len,
    input  logic [          NUM_CTX-1:0]                      i_ctx_abort,
    output logic                                              o_wr_valid,
    output ctx_t                                              o_wr_ctx,
    output logic [$clog2(MAX_DBUFS)-1:0]                      o_wr_index,
    output logic [                 15:0]                      o_wr_first,
    output logic                                              o_done_valid,
    output ctx_t                                              o_done_ctx,
    output logic                                              o_done_ok,
    output logic                                              o_busy,
    output ctx_t                                              o_busy_ctx
);

  localparam int unsigned INDEX_W = $clog2(MAX_DBUFS);
  localparam int unsigned COUNT_W = $clog2(MAX_DBUFS) + 1;
  localparam int unsigned PITCH_W = 34;
  localparam int unsigned REM_W = PITCH_W + 1;

  typedef enum logic [2:0] {
    RS_IDLE   = 3'd0,
    RS_LENGTH = 3'd1,
    RS_RANGE  = 3'd2,
    RS_DIVIDE = 3'd3,
    RS_SUM    = 3'd4,
    RS_WRITE  = 3'd5,
    RS_LOAD   = 3'd6
  } rows_state_e;

  rows_state_e state_r;
  ctx_t ctx_r;
  logic [INDEX_W-1:0] index_r;
  logic [COUNT_W-1:0] count_r;
  logic [15:0] rows_m_r;
  logic [17:0] width_r;
  logic [PITCH_W-1:0] pitch_r;
  logic [15:0] first_r;
  logic [15:0] next_r;
  logic enough_r;
  logic [31:0] length_r;
  logic [31:0] dividend_r;
  logic [REM_W-1:0] rem_r;
  logic [15:0] quotient_r;
  logic [3:0] bit_r;

  logic [NUM_CTX-1:0] grant;
  ctx_t grant_idx;
  logic grant_valid;
  logic start;
  logic abort;
  logic [15:0] grant_m;
  logic [15:0] grant_n;
  logic [31:0] grant_ldd;
  fmt_out_e grant_out;
  logic [REM_W-1:0] trial;
  logic [REM_W:0] trial_diff;
  logic trial_ge;
  logic [17:0] sum;
  logic last;

  assign start = state_r == RS_IDLE && grant_valid;
  assign abort = state_r != RS_IDLE && i_ctx_abort[ctx_r];

  abx_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req & ~i_ctx_abort),
      .i_accept   (start),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign grant_m = i_job[grant_idx].cmd.m;
  assign grant_n = i_job[grant_idx].cmd.n;
  assign grant_ldd = i_job[grant_idx].cmd.ldd;
  assign grant_out = i_job[grant_idx].cmd.fmt.out_fmt;

  // One quotient bit a cycle, restoring
  assign trial = {rem_r[REM_W-2:0], dividend_r[{1'b0, bit_r}]};
  assign trial_diff = {1'b0, trial} - {2'b0, pitch_r};
  assign trial_ge = !trial_diff[REM_W];

  // Rows of this descriptor are quotient + 1, saturated past any M
  assign sum = {2'b0, first_r} + {2'b0, quotient_r} + 18'd1;
  assign last = COUNT_W'(index_r) + 1'b1 == count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RS_IDLE;
      ctx_r <= '0;
      index_r <= '0;
      count_r <= '0;
      rows_m_r <= '0;
      width_r <= '0;
      pitch_r <= '0;
      first_r <= '0;
      next_r <= '0;
      enough_r <= 1'b0;
      length_r <= '0;
      dividend_r <= '0;
      rem_r <= '0;
      quotient_r <= '0;
      bit_r <= '0;
    end else if (abort) begin
      state_r <= RS_IDLE;
    end else begin
      case (state_r)
        RS_IDLE: begin
          if (start) begin
            state_r <= RS_LOAD;
            ctx_r <= grant_idx;
            index_r <= '0;
            count_r <= i_job[grant_idx].dbuf_count;
            rows_m_r <= grant_m;
            first_r <= '0;
            if (out_bytes(grant_out) == 3'd1) begin
              width_r <= {2'b0, grant_n};
              pitch_r <= {2'b0, grant_ldd};
            end else begin
              width_r <= {grant_n, 2'b0};
              pitch_r <= {grant_ldd, 2'b0};
            end
          end
        end

        // Register the length, a wide select, before it is checked
        RS_LOAD: begin
          state_r  <= RS_LENGTH;
          length_r <= i_dbuf_len[ctx_r][index_r];
        end

        // A descriptor shorter than one row fails the job
        RS_LENGTH: begin
          if (length_r < 32'(width_r)) begin
            state_r <= RS_IDLE;
          end else begin
            state_r <= RS_RANGE;
          end
          dividend_r <= length_r - 32'(width_r);
          enough_r   <= first_r >= rows_m_r;
        end

        // Skip the divide when M is already covered or the quotient saturates
        RS_RANGE: begin
          if (enough_r) begin
            state_r <= RS_WRITE;
            next_r  <= first_r;
          end else if (PITCH_W'(dividend_r[31:16]) >= pitch_r) begin
            state_r <= RS_WRITE;
            next_r  <= 16'hFFFF;
          end else begin
            state_r <= RS_DIVIDE;
            rem_r <= REM_W'(dividend_r[31:16]);
            quotient_r <= '0;
            bit_r <= 4'd15;
          end
        end

        RS_DIVIDE: begin
          rem_r <= trial_ge ? trial_diff[REM_W-1:0] : trial;
          quotient_r <= {quotient_r[14:0], trial_ge};
          bit_r <= bit_r - 4'd1;
          if (bit_r == 4'd0) begin
            state_r <= RS_SUM;
          end
        end

        RS_SUM: begin
          state_r <= RS_WRITE;
          next_r  <= (sum > 18'hFFFF) ? 16'hFFFF : sum[15:0];
        end

        default: begin
          first_r <= next_r;
          index_r <= index_r + 1'b1;
          state_r <= last ? RS_IDLE : RS_LOAD;
        end
      endcase
    end
  end

  // First row of each descriptor, then the verdict
  assign o_wr_valid = state_r == RS_WRITE && !abort;
  assign o_wr_ctx = ctx_r;
  assign o_wr_index = index_r;
  assign o_wr_first = first_r;

  assign o_done_valid = !abort && ((state_r == RS_WRITE && last) ||
                                   (state_r == RS_LENGTH && length_r < 32'(width_r)));
  assign o_done_ctx = ctx_r;
  assign o_done_ok = state_r == RS_WRITE && next_r >= rows_m_r;

  assign o_busy = state_r != RS_IDLE;
  assign o_busy_ctx = ctx_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (start |-> grant[grant_idx] && i_job[grant_idx].dbuf_count != '0);
  assert property (start |-> i_job[grant_idx].dbuf_count <= COUNT_W'(MAX_DBUFS));
  // The remainder stays below the divisor
  assert property (state_r == RS_DIVIDE |-> rem_r < REM_W'(pitch_r));
  // First rows never decrease
  assert property (o_wr_valid |-> next_r >= first_r);
  assert property (o_busy |-> i_req[ctx_r] || i_ctx_abort[ctx_r]);
`endif

endmodule : abx_ring_rows
