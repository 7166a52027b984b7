// Write engine W channel

module abx_wdma_wsend
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_wq_valid,
    output logic                      o_wq_ready,
    input  wr_wq_t                    i_wq,
    input  logic                      i_wbuf_we,
    input  logic     [    WBUF_W-1:0] i_wbuf_addr,
    input  wr_beat_t                  i_wbuf_beat,
    output logic     [WBUF_CNT_W-1:0] o_wbuf_freed,
    input  logic                      i_cw_beat_valid,
    output logic                      o_cw_beat_pop,
    input  wr_beat_t                  i_cw_beat,
    input  logic     [   NUM_CTX-1:0] i_ctx_abort,
    output logic                      o_w_valid,
    input  logic                      i_w_ready,
    output wr_beat_t                  o_w_beat,
    output logic                      o_w_last
);

  localparam int unsigned PF_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  if (PREFETCH_DEPTH < 2) begin : g_check_depth
    $error("abx_wdma_wsend: WR_PREFETCH_DEPTH must be at least 2");
  end

  typedef struct packed {
    wr_beat_t beat;
    logic     last;
  } w_item_t;

  logic                              wq_valid;
  logic                              wq_pop;
  wr_wq_t                            wq_head;
  logic     [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic     [            WBUF_W-1:0] rd_ptr_r;
  logic     [           BURST_W-1:0] beat_r;
  logic                              room;
  logic                              head_last;
  logic                              send_d;
  logic                              send_cw;
  logic                              discard;
  wr_beat_t                          ram_beat;
  logic                              inflight_r;
  logic                              inflight_cw_r;
  logic                              inflight_last_r;
  logic                              inflight_clear_r;
  ctx_t                              inflight_ctx_r;
  wr_beat_t                          cw_beat_r;
  logic                              pf_push;
  w_item_t                           pf_in;
  logic                              pf_ready;
  logic                              pf_valid;
  w_item_t                           pf_out;
  logic     [        PF_COUNT_W-1:0] pf_count;

  abx_fifo #(
      .WIDTH($bits(wr_wq_t)),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wq_valid),
      .o_ready(o_wq_ready),
      .i_data (i_wq),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  abx_ram_1r1w #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(WBUF_BEATS)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_we   (i_wbuf_we),
      .i_waddr(i_wbuf_addr),
      .i_wdata(i_wbuf_beat),
      .i_re   (send_d),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_beat)
  );

  // Issue one beat a cycle while the prefetch buffer has room for it
  assign room = PF_COUNT_W'(pf_count) + PF_COUNT_W'(inflight_r) < PF_COUNT_W'(PREFETCH_DEPTH);
  assign head_last = beat_r == wq_head.beats - 1'b1;
  assign discard = wq_valid && wq_head.kind == WQ_DISCARD;
  assign send_d = wq_valid && wq_head.kind == WQ_D && room;
  assign send_cw = wq_valid && wq_head.kind == WQ_CW && room && i_cw_beat_valid;
  assign wq_pop = discard || ((send_d || send_cw) && head_last);
  assign o_cw_beat_pop = send_cw;
  assign o_wbuf_freed = discard ? WBUF_CNT_W'(wq_head.beats) : WBUF_CNT_W'(send_d);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      beat_r <= '0;
      inflight_r <= 1'b0;
    end else begin
      if (discard) begin
        rd_ptr_r <= rd_ptr_r + WBUF_W'(wq_head.beats);
      end else if (send_d) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (send_d || send_cw) begin
        beat_r <= head_last ? '0 : beat_r + 1'b1;
      end
      inflight_r <= send_d || send_cw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_d || send_cw) begin
      inflight_cw_r <= send_cw;
      inflight_last_r <= head_last;
      inflight_clear_r <= send_d && i_ctx_abort[wq_head.ctx];
      inflight_ctx_r <= wq_head.ctx;
    end
    if (send_cw) begin
      cw_beat_r <= i_cw_beat;
    end
  end

  // Beats of an aborted job go out with no strobes
  always_comb begin
    pf_in.beat = inflight_cw_r ? cw_beat_r : ram_beat;
    pf_in.last = inflight_last_r;
    if (!inflight_cw_r && (inflight_clear_r || i_ctx_abort[inflight_ctx_r])) begin
      pf_in.beat.strb = '0;
    end
  end

  assign pf_push = inflight_r;

  abx_fifo #(
      .WIDTH($bits(w_item_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pf_push),
      .o_ready(pf_ready),
      .i_data (pf_in),
      .o_valid(pf_valid),
      .i_ready(i_w_ready),
      .o_data (pf_out),
      .o_count(pf_count)
  );

  assign o_w_valid = pf_valid;
  assign o_w_beat  = pf_out.beat;
  assign o_w_last  = pf_out.last;

  logic unused;
  assign unused = ^{wq_count};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_push |-> pf_ready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_valid |-> wq_head.beats != '0);
`endif

endmodule
