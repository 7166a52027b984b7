// Write engine

module abx_wdma
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_wdma_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_m_axi_awvalid,
    input  logic                        i_m_axi_awready,
    output logic     [    AXI_ID_W-1:0] o_m_axi_awid,
    output logic     [  AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic     [             7:0] o_m_axi_awlen,
    output logic     [             2:0] o_m_axi_awsize,
    output logic     [             1:0] o_m_axi_awburst,
    output logic     [             3:0] o_m_axi_awcache,
    output logic     [             2:0] o_m_axi_awprot,
    output logic     [     QUEUE_W-1:0] o_m_axi_awuser,
    output logic                        o_m_axi_wvalid,
    input  logic                        i_m_axi_wready,
    output logic     [  AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic     [AXI_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                        o_m_axi_wlast,
    input  logic                        i_m_axi_bvalid,
    output logic                        o_m_axi_bready,
    input  logic     [    AXI_ID_W-1:0] i_m_axi_bid,
    input  logic     [             1:0] i_m_axi_bresp,
    input  logic                        i_rb_valid,
    output logic                        o_rb_ready,
    input  rb_t                         i_rb,
    output logic                        o_slot_free_valid,
    output logic                        o_slot_free,
    output logic                        o_sp_valid,
    input  logic                        i_sp_ready,
    output sp_req_t                     o_sp_req,
    input  logic                        i_sp_rsp_valid,
    input  sp_rsp_t                     i_sp_rsp,
    input  logic                        i_cw_valid,
    output logic                        o_cw_ready,
    input  cw_req_t                     i_cw,
    output logic                        o_cwr_valid,
    output cw_rsp_t                     o_cwr,
    input  job_t     [     NUM_CTX-1:0] i_job,
    input  logic     [     NUM_CTX-1:0] i_ctx_abort,
    output logic                        o_stored_valid,
    output ctx_t                        o_stored_ctx,
    output logic     [     NUM_CTX-1:0] o_ctx_idle,
    output logic     [  NUM_QUEUES-1:0] o_q_busy,
    output logic                        o_err_valid,
    output job_err_t                    o_err,
    output logic                        o_stray,
    output logic     [    AXI_ID_W-1:0] o_stray_id
);

  localparam int unsigned AW_W = AXI_ID_W + ADDR_LINE_W + 8 + QUEUE_W;
  localparam int unsigned W_W = $bits(wr_beat_t) + 1;
  localparam int unsigned B_W = AXI_ID_W + 2;

  // Rows to the staging reader
  logic                         row_valid;
  logic                         row_ready;
  wr_row_t                      row;

  // Staging reader to tracker and W sender
  logic                         created_valid;
  ctx_t                         created_ctx;
  qid_t                         created_qid;
  logic                         dburst_valid;
  wr_dburst_t                   dburst;
  logic                         dburst_complete;
  logic                         dburst_pop;
  logic                         wbuf_we;
  logic       [     WBUF_W-1:0] wbuf_addr;
  wr_beat_t                     wbuf_beat;
  logic       [ WBUF_CNT_W-1:0] wbuf_freed;
  logic                         rb_end_valid;
  ctx_t                         rb_end_ctx;
  logic                         rb_end_job_last;
  logic                         poison_valid;
  ctx_t                         poison_ctx;

  // Completion port
  logic                         cw_accept;
  qid_t                         cw_accept_qid;
  logic                         cburst_valid;
  logic                         cburst_pop;
  wr_cburst_t                   cburst;
  logic                         cw_beat_valid;
  logic                         cw_beat_pop;
  wr_beat_t                     cw_beat;

  // AXI channels inside the slices
  logic                         aw_valid;
  logic                         aw_ready;
  logic       [   AXI_ID_W-1:0] aw_id;
  logic       [ADDR_LINE_W-1:0] aw_line;
  logic       [            7:0] aw_len;
  qid_t                         aw_user;
  logic       [   AXI_ID_W-1:0] aw_out_id;
  logic       [ADDR_LINE_W-1:0] aw_out_line;
  qid_t                         aw_out_user;
  logic                         wq_valid;
  logic                         wq_ready;
  wr_wq_t                       wq;
  logic                         w_valid;
  logic                         w_ready;
  wr_beat_t                     w_beat;
  logic                         w_last;
  wr_beat_t                     w_out_beat;
  logic                         b_valid;
  logic                         b_ready;
  logic       [   AXI_ID_W-1:0] b_id;
  logic       [            1:0] b_resp;

  abx_wdma_rows u_rows (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rb_valid (i_rb_valid),
      .o_rb_ready (o_rb_ready),
      .i_rb       (i_rb),
      .i_job      (i_job),
      .i_ctx_abort(i_ctx_abort),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row      (row)
  );

  abx_wdma_read u_read (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_row_valid      (row_valid),
      .o_row_ready      (row_ready),
      .i_row            (row),
      .i_ctx_abort      (i_ctx_abort),
      .o_sp_valid       (o_sp_valid),
      .i_sp_ready       (i_sp_ready),
      .o_sp_req         (o_sp_req),
      .i_sp_rsp_valid   (i_sp_rsp_valid),
      .i_sp_rsp         (i_sp_rsp),
      .o_created_valid  (created_valid),
      .o_created_ctx    (created_ctx),
      .o_created_qid    (created_qid),
      .o_dburst_valid   (dburst_valid),
      .o_dburst         (dburst),
      .o_dburst_complete(dburst_complete),
      .i_dburst_pop     (dburst_pop),
      .o_wbuf_we        (wbuf_we),
      .o_wbuf_addr      (wbuf_addr),
      .o_wbuf_beat      (wbuf_beat),
      .i_wbuf_freed     (wbuf_freed),
      .o_rb_end_valid   (rb_end_valid),
      .o_rb_end_ctx     (rb_end_ctx),
      .o_rb_end_job_last(rb_end_job_last),
      .o_slot_free_valid(o_slot_free_valid),
      .o_slot_free      (o_slot_free),
      .o_poison_valid   (poison_valid),
      .o_poison_ctx     (poison_ctx)
  );

  abx_wdma_cw u_cw (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cw_valid    (i_cw_valid),
      .o_cw_ready    (o_cw_ready),
      .i_cw          (i_cw),
      .o_accept_valid(cw_accept),
      .o_accept_qid  (cw_accept_qid),
      .o_burst_valid (cburst_valid),
      .i_burst_pop   (cburst_pop),
      .o_burst       (cburst),
      .o_beat_valid  (cw_beat_valid),
      .i_beat_pop    (cw_beat_pop),
      .o_beat        (cw_beat)
  );

  abx_wdma_track u_track (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dburst_valid   (dburst_valid),
      .i_dburst         (dburst),
      .i_dburst_complete(dburst_complete),
      .o_dburst_pop     (dburst_pop),
      .i_cburst_valid   (cburst_valid),
      .i_cburst         (cburst),
      .o_cburst_pop     (cburst_pop),
      .o_aw_valid       (aw_valid),
      .i_aw_ready       (aw_ready),
      .o_aw_id          (aw_id),
      .o_aw_line        (aw_line),
      .o_aw_len         (aw_len),
      .o_aw_user        (aw_user),
      .o_wq_valid       (wq_valid),
      .i_wq_ready       (wq_ready),
      .o_wq             (wq),
      .i_b_valid        (b_valid),
      .o_b_ready        (b_ready),
      .i_b_id           (b_id),
      .i_b_resp         (b_resp),
      .i_rb_accept      (i_rb_valid && o_rb_ready),
      .i_rb_accept_ctx  (i_rb.ctx),
      .i_created_valid  (created_valid),
      .i_created_ctx    (created_ctx),
      .i_created_qid    (created_qid),
      .i_rb_end_valid   (rb_end_valid),
      .i_rb_end_ctx     (rb_end_ctx),
      .i_rb_end_job_last(rb_end_job_last),
      .i_cw_accept      (cw_accept),
      .i_cw_accept_qid  (cw_accept_qid),
      .i_poison_valid   (poison_valid),
      .i_poison_ctx     (poison_ctx),
      .i_ctx_abort      (i_ctx_abort),
      .o_cwr_valid      (o_cwr_valid),
      .o_cwr            (o_cwr),
      .o_stored_valid   (o_stored_valid),
      .o_stored_ctx     (o_stored_ctx),
      .o_ctx_idle       (o_ctx_idle),
      .o_q_busy         (o_q_busy),
      .o_err_valid      (o_err_valid),
      .o_err            (o_err),
      .o_stray          (o_stray),
      .o_stray_id       (o_stray_id)
  );

  abx_wdma_wsend u_wsend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wq_valid     (wq_valid),
      .o_wq_ready     (wq_ready),
      .i_wq           (wq),
      .i_wbuf_we      (wbuf_we),
      .i_wbuf_addr    (wbuf_addr),
      .i_wbuf_beat    (wbuf_beat),
      .o_wbuf_freed   (wbuf_freed),
      .i_cw_beat_valid(cw_beat_valid),
      .o_cw_beat_pop  (cw_beat_pop),
      .i_cw_beat      (cw_beat),
      .i_ctx_abort    (i_ctx_abort),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w_beat       (w_beat),
      .o_w_last       (w_last)
  );

  // Register the AW channel
  abx_reg_slice #(
      .WIDTH(AW_W)
  ) u_aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_valid),
      .o_ready(aw_ready),
      .i_data ({aw_id, aw_line, aw_len, aw_user}),
      .o_valid(o_m_axi_awvalid),
      .i_ready(i_m_axi_awready),
      .o_data ({aw_out_id, aw_out_line, o_m_axi_awlen, aw_out_user})
  );

  assign o_m_axi_awid = aw_out_id;
  assign o_m_axi_awaddr = {aw_out_line, LINE_SHIFT'(0)};
  assign o_m_axi_awuser = aw_out_user;
  assign o_m_axi_awsize = 3'(LINE_SHIFT);
  assign o_m_axi_awburst = 2'b01;
  assign o_m_axi_awcache = 4'b0011;
  assign o_m_axi_awprot = 3'b000;

  // Register the W channel
  abx_reg_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_valid),
      .o_ready(w_ready),
      .i_data ({w_beat, w_last}),
      .o_valid(o_m_axi_wvalid),
      .i_ready(i_m_axi_wready),
      .o_data ({w_out_beat, o_m_axi_wlast})
  );

  assign o_m_axi_wdata = w_out_beat.data;
  assign o_m_axi_wstrb = w_out_beat.strb;

  // Register the B channel
  abx_reg_slice #(
      .WIDTH(B_W)
  ) u_b_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_m_axi_bvalid),
      .o_ready(o_m_axi_bready),
      .i_data ({i_m_axi_bid, i_m_axi_bresp}),
      .o_valid(b_valid),
      .i_ready(b_ready),
      .o_data ({b_id, b_resp})
  );

  // A joined burst of a whole page must fit one AXI4 INCR burst
  if (PAGE_LINES > 256) begin : g_page_check
    $error("a 4 KiB page holds more than 256 beats");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |->
    (o_m_axi_awaddr[11:0] >> LINE_SHIFT) + 12'(o_m_axi_awlen) < 12'(PAGE_LINES));
`endif

endmodule
