// Abony-MXU top level

module abx_top
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // AXI4-Lite subordinate
  input  logic                      i_s_axil_awvalid,
  output logic                      o_s_axil_awready,
  input  logic [CSR_ADDR_W-1:0]     i_s_axil_awaddr,
  input  logic [2:0]                i_s_axil_awprot,
  input  logic                      i_s_axil_wvalid,
  output logic                      o_s_axil_wready,
  input  logic [31:0]               i_s_axil_wdata,
  input  logic [3:0]                i_s_axil_wstrb,
  output logic                      o_s_axil_bvalid,
  input  logic                      i_s_axil_bready,
  output logic [1:0]                o_s_axil_bresp,
  input  logic                      i_s_axil_arvalid,
  output logic                      o_s_axil_arready,
  input  logic [CSR_ADDR_W-1:0]     i_s_axil_araddr,
  input  logic [2:0]                i_s_axil_arprot,
  output logic                      o_s_axil_rvalid,
  input  logic                      i_s_axil_rready,
  output logic [31:0]               o_s_axil_rdata,
  output logic [1:0]                o_s_axil_rresp,

  // AXI4 manager
  output logic                      o_m_axi_awvalid,
  input  logic                      i_m_axi_awready,
  output logic [AXI_ID_W-1:0]       o_m_axi_awid,
  output logic [AXI_ADDR_W-1:0]     o_m_axi_awaddr,
  output logic [7:0]                o_m_axi_awlen,
  output logic [2:0]                o_m_axi_awsize,
  output logic [1:0]                o_m_axi_awburst,
  output logic [3:0]                o_m_axi_awcache,
  output logic [2:0]                o_m_axi_awprot,
  output logic [QUEUE_W-1:0]        o_m_axi_awuser,
  output logic                      o_m_axi_wvalid,
  input  logic                      i_m_axi_wready,
  output logic [AXI_DATA_W-1:0]     o_m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]   o_m_axi_wstrb,
  output logic                      o_m_axi_wlast,
  input  logic                      i_m_axi_bvalid,
  output logic                      o_m_axi_bready,
  input  logic [AXI_ID_W-1:0]       i_m_axi_bid,
  input  logic [1:0]                i_m_axi_bresp,
  output logic                      o_m_axi_arvalid,
  input  logic                      i_m_axi_arready,
  output logic [AXI_ID_W-1:0]       o_m_axi_arid,
  output logic [AXI_ADDR_W-1:0]     o_m_axi_araddr,
  output logic [7:0]                o_m_axi_arlen,
  output logic [2:0]                o_m_axi_arsize,
  output logic [1:0]                o_m_axi_arburst,
  output logic [3:0]                o_m_axi_arcache,
  output logic [2:0]                o_m_axi_arprot,
  output logic [QUEUE_W-1:0]        o_m_axi_aruser,
  input  logic                      i_m_axi_rvalid,
  output logic                      o_m_axi_rready,
  input  logic [AXI_ID_W-1:0]       i_m_axi_rid,
  input  logic [AXI_DATA_W-1:0]     i_m_axi_rdata,
  input  logic [1:0]                i_m_axi_rresp,
  input  logic                      i_m_axi_rlast,

  // Interrupts
  output logic [NUM_QUEUES-1:0]     o_irq
);

  // Queue configuration and lifecycle
  q_cfg_t    [NUM_QUEUES-1:0]       q_cfg;
  q_status_t [NUM_QUEUES-1:0]       q_status;
  logic      [NUM_QUEUES-1:0]       q_doorbell;
  logic      [NUM_QUEUES-1:0]       q_reset_req;
  logic      [NUM_QUEUES-1:0]       q_locked;
  logic      [NUM_QUEUES-1:0]       q_force_disable;
  logic      [NUM_QUEUES-1:0]       q_error;
  logic      [NUM_QUEUES-1:0]       q_accept_en;
  logic      [NUM_QUEUES-1:0]       q_stop;
  logic      [NUM_QUEUES-1:0]       q_kill;
  logic      [NUM_QUEUES-1:0]       q_clear;
  logic      [NUM_QUEUES-1:0][15:0] q_last_avail;
  logic      [NUM_QUEUES-1:0][15:0] q_used_idx;
  logic      [NUM_QUEUES-1:0]       q_done_valid;
  logic      [NUM_QUEUES-1:0][2:0]  q_done_count;
  logic      [NUM_QUEUES-1:0]       q_ring_idle;
  logic      [NUM_QUEUES-1:0]       q_cmpl_idle;
  logic      [NUM_QUEUES-1:0]       q_rd_busy;
  logic      [NUM_QUEUES-1:0]       q_wr_busy;
  logic                             quiesce;
  logic                             idle;

  // Error log and counters
  logic                             log_valid;
  logic                             log_ready;
  err_log_t                         log_entry;
  logic                             cnt_ecc_corr;
  logic                             cnt_ecc_uncorr;
  logic                             cnt_cksum;
  logic                             cnt_retry;
  logic                             cnt_scrub_corr;
  logic                             cnt_scrub_uncorr;
  logic                             scrub_en;
  logic      [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic                             scrub_pass;
  logic                             spad_ready;

  // Job table and context lifecycle
  job_t      [NUM_CTX-1:0]          job;
  logic      [NUM_CTX-1:0]          ctx_busy;
  logic      [NUM_CTX-1:0]          ctx_abort;
  logic      [NUM_CTX-1:0]          ctx_release;
  logic      [NUM_CTX-1:0]          ctx_run;
  logic      [NUM_CTX-1:0]          ctx_read_shown;
  logic      [NUM_CTX-1:0]          ctx_retry;
  logic      [NUM_CTX-1:0]          ring_ctx_idle;
  logic      [NUM_CTX-1:0]          seq_ctx_idle;
  logic      [NUM_CTX-1:0]          rdma_ctx_idle;
  logic      [NUM_CTX-1:0]          wdma_ctx_idle;
  logic      [NUM_CTX-1:0]          feed_ctx_idle;
  logic      [NUM_CTX-1:0]          acc_ctx_idle;
  logic      [NUM_CTX-1:0]          post_ctx_idle;

  // Ring reads
  logic                             ring_rd_valid;
  logic                             ring_rd_ready;
  ring_rd_req_t                     ring_rd_req;
  logic                             ring_rsp_valid;
  ring_rd_rsp_t                     ring_rsp;

  // Return records and no-notify
  logic                             accept_valid;
  logic                             accept_ready;
  accept_t                          accept;
  logic                             final_valid;
  result_t                          final_result;
  logic                             nn_valid;
  logic                             nn_ready;
  qid_t                             nn_qid;
  logic                             nn_set;
  logic      [NUM_QUEUES-1:0]       nn_done;

  // Dispatch
  logic      [NUM_QUEUES-1:0]       disp_valid;
  ctx_t      [NUM_QUEUES-1:0]       disp_ctx;
  logic      [NUM_QUEUES-1:0]       disp_take;

  // Errors into abx_ras
  logic                             walk_fail_valid;
  job_err_t                         walk_fail;
  logic                             ring_qerr_valid;
  q_err_t                           ring_qerr;
  logic                             cmpl_qerr_valid;
  q_err_t                           cmpl_qerr;
  logic                             rdma_err_valid;
  job_err_t                         rdma_err;
  logic                             wdma_err_valid;
  job_err_t                         wdma_err;
  logic                             seq_err_valid;
  job_err_t                         seq_err;
  logic                             feed_err_valid;
  job_err_t                         feed_err;
  logic                             acc_err_valid;
  job_err_t                         acc_err;
  logic                             post_err_valid;
  job_err_t                         post_err;
  logic                             rdma_stray;
  logic      [AXI_ID_W-1:0]         rdma_stray_id;
  logic                             wdma_stray;
  logic      [AXI_ID_W-1:0]         wdma_stray_id;

  // Operand loads
  logic                             ld_valid;
  logic                             ld_ready;
  ld_req_t                          ld_req;
  logic                             ld_open_valid;
  logic                             ld_open_ready;
  logic                             ld_done_valid;
  logic      [LD_TAG_W-1:0]         ld_done_tag;

  // Passes
  logic                             pass_valid;
  logic                             feed_pass_ready;
  logic                             feed_skip_valid;
  logic      [PASS_SEQ_W-1:0]       feed_skip_seq;
  logic                             acc_pass_ready;
  pass_t                            pass;
  logic                             pass_done_valid;
  logic      [PASS_ID_W-1:0]        pass_done_id;
  logic                             pass_done_bad;

  // Array datapath
  a_op_t     [ARRAY_ROWS-1:0]       array_a;
  b_op_t     [ARRAY_COLS-1:0]       array_b;
  bsum_t                            array_bsum;
  drain_t    [ARRAY_ROWS-1:0][DRAIN_HALVES-1:0] array_drain;
  chk_t      [ARRAY_ROWS-1:0]       array_chk;
  arr_err_t                         array_err;
  logic                             array_busy;
  logic                             mx_valid;
  mx_blk_t                          mx_blk;

  // Results and stores
  logic                             acc_out_valid;
  logic                             acc_out_ready;
  acc_out_t                         acc_out;
  logic                             rb_valid;
  logic                             rb_ready;
  rb_t                              rb;
  logic                             slot_free_valid;
  logic                             slot_free;
  logic                             vec_release_valid;
  logic                             vec_release_half;
  logic                             stored_valid;
  ctx_t                             stored_ctx;

  // Completion writes
  logic                             cw_valid;
  logic                             cw_ready;
  cw_req_t                          cw_req;
  logic                             cwr_valid;
  cw_rsp_t                          cwr;

  // Scratchpad ports. The read engine only writes, so its response is unused, and
  // the idle ports leave their ready and response open.
  logic      [SP_PORTS-1:0]         sp_req_valid;
  sp_req_t   [SP_PORTS-1:0]         sp_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [SP_PORTS-1:0]         sp_req_ready;
  logic      [SP_PORTS-1:0]         sp_rsp_valid;
  sp_rsp_t   [SP_PORTS-1:0]         sp_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Build checks
  if (SPAD_USED_LINES > SPAD_LINES) begin : gen_spad_check
    $error("scratchpad regions exceed the scratchpad");
  end

  // Registers and interrupts
  abx_csr u_csr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_s_axil_awvalid   (i_s_axil_awvalid),
    .o_s_axil_awready   (o_s_axil_awready),
    .i_s_axil_awaddr    (i_s_axil_awaddr),
    .i_s_axil_awprot    (i_s_axil_awprot),
    .i_s_axil_wvalid    (i_s_axil_wvalid),
    .o_s_axil_wready    (o_s_axil_wready),
    .i_s_axil_wdata     (i_s_axil_wdata),
    .i_s_axil_wstrb     (i_s_axil_wstrb),
    .o_s_axil_bvalid    (o_s_axil_bvalid),
    .i_s_axil_bready    (i_s_axil_bready),
    .o_s_axil_bresp     (o_s_axil_bresp),
    .i_s_axil_arvalid   (i_s_axil_arvalid),
    .o_s_axil_arready   (o_s_axil_arready),
    .i_s_axil_araddr    (i_s_axil_araddr),
    .i_s_axil_arprot    (i_s_axil_arprot),
    .o_s_axil_rvalid    (o_s_axil_rvalid),
    .i_s_axil_rready    (i_s_axil_rready),
    .o_s_axil_rdata     (o_s_axil_rdata),
    .o_s_axil_rresp     (o_s_axil_rresp),
    .o_q_cfg            (q_cfg),
    .o_q_doorbell       (q_doorbell),
    .o_q_reset_req      (q_reset_req),
    .i_q_locked         (q_locked),
    .i_q_force_disable  (q_force_disable),
    .i_q_status         (q_status),
    .i_q_last_avail     (q_last_avail),
    .i_q_used_idx       (q_used_idx),
    .i_q_done_valid     (q_done_valid),
    .i_q_done_count     (q_done_count),
    .i_q_error          (q_error),
    .o_irq              (o_irq),
    .o_quiesce          (quiesce),
    .i_idle             (idle),
    .i_log_valid        (log_valid),
    .o_log_ready        (log_ready),
    .i_log              (log_entry),
    .i_cnt_ecc_corr     (cnt_ecc_corr),
    .i_cnt_ecc_uncorr   (cnt_ecc_uncorr),
    .i_cnt_cksum        (cnt_cksum),
    .i_cnt_retry        (cnt_retry),
    .i_stray_r_valid    (rdma_stray),
    .i_stray_r_id       (rdma_stray_id),
    .i_stray_b_valid    (wdma_stray),
    .i_stray_b_id       (wdma_stray_id),
    .i_spad_ready       (spad_ready),
    .o_scrub_en         (scrub_en),
    .o_scrub_interval   (scrub_interval),
    .i_scrub_pass       (scrub_pass),
    .i_cnt_scrub_corr   (cnt_scrub_corr),
    .i_cnt_scrub_uncorr (cnt_scrub_uncorr),
    .i_array_busy       (array_busy)
  );

  // Queue lifecycle, watchdog and error aggregation
  abx_ras u_ras (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_q_cfg            (q_cfg),
    .i_q_reset_req      (q_reset_req),
    .o_q_locked         (q_locked),
    .o_q_force_disable  (q_force_disable),
    .o_q_status         (q_status),
    .o_q_error          (q_error),
    .o_q_accept_en      (q_accept_en),
    .o_q_stop           (q_stop),
    .o_q_kill           (q_kill),
    .o_q_clear          (q_clear),
    .i_q_ring_idle      (q_ring_idle),
    .i_q_cmpl_idle      (q_cmpl_idle),
    .i_q_rd_busy        (q_rd_busy),
    .i_q_wr_busy        (q_wr_busy),
    .i_q_done_valid     (q_done_valid),
    .i_q_done_count     (q_done_count),
    .i_quiesce          (quiesce),
    .o_idle             (idle),
    .i_job              (job),
    .i_ctx_busy         (ctx_busy),
    .i_ctx_run          (ctx_run),
    .i_ctx_retry        (ctx_retry),
    .i_ring_ctx_idle    (ring_ctx_idle),
    .i_seq_ctx_idle     (seq_ctx_idle),
    .i_rdma_ctx_idle    (rdma_ctx_idle),
    .i_wdma_ctx_idle    (wdma_ctx_idle),
    .i_feed_ctx_idle    (feed_ctx_idle),
    .i_acc_ctx_idle     (acc_ctx_idle),
    .i_post_ctx_idle    (post_ctx_idle),
    .i_stored_valid     (stored_valid),
    .i_stored_ctx       (stored_ctx),
    .i_walk_fail_valid  (walk_fail_valid),
    .i_walk_fail        (walk_fail),
    .i_ring_qerr_valid  (ring_qerr_valid),
    .i_ring_qerr        (ring_qerr),
    .i_cmpl_qerr_valid  (cmpl_qerr_valid),
    .i_cmpl_qerr        (cmpl_qerr),
    .i_rdma_err_valid   (rdma_err_valid),
    .i_rdma_err         (rdma_err),
    .i_wdma_err_valid   (wdma_err_valid),
    .i_wdma_err         (wdma_err),
    .i_seq_err_valid    (seq_err_valid),
    .i_seq_err          (seq_err),
    .i_feed_err_valid   (feed_err_valid),
    .i_feed_err         (feed_err),
    .i_acc_err_valid    (acc_err_valid),
    .i_acc_err          (acc_err),
    .i_post_err_valid   (post_err_valid),
    .i_post_err         (post_err),
    .o_ctx_abort        (ctx_abort),
    .o_ctx_release      (ctx_release),
    .o_final_valid      (final_valid),
    .o_final            (final_result),
    .o_log_valid        (log_valid),
    .i_log_ready        (log_ready),
    .o_log              (log_entry),
    .o_cnt_retry        (cnt_retry)
  );

  // Avail poller and chain walker
  abx_ring u_ring (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_q_cfg            (q_cfg),
    .i_q_doorbell       (q_doorbell),
    .i_q_accept_en      (q_accept_en),
    .i_q_stop           (q_stop),
    .i_q_clear          (q_clear),
    .o_q_last_avail     (q_last_avail),
    .o_q_idle           (q_ring_idle),
    .o_rd_valid         (ring_rd_valid),
    .i_rd_ready         (ring_rd_ready),
    .o_rd_req           (ring_rd_req),
    .i_rsp_valid        (ring_rsp_valid),
    .i_rsp              (ring_rsp),
    .o_accept_valid     (accept_valid),
    .i_accept_ready     (accept_ready),
    .o_accept           (accept),
    .i_q_done_valid     (q_done_valid),
    .i_q_done_count     (q_done_count),
    .o_nn_valid         (nn_valid),
    .i_nn_ready         (nn_ready),
    .o_nn_qid           (nn_qid),
    .o_nn_set           (nn_set),
    .i_nn_done          (nn_done),
    .o_job              (job),
    .o_ctx_busy         (ctx_busy),
    .o_disp_valid       (disp_valid),
    .o_disp_ctx         (disp_ctx),
    .i_disp_take        (disp_take),
    .o_walk_fail_valid  (walk_fail_valid),
    .o_walk_fail        (walk_fail),
    .o_qerr_valid       (ring_qerr_valid),
    .o_qerr             (ring_qerr),
    .i_ctx_abort        (ctx_abort),
    .i_ctx_release      (ctx_release),
    .o_ctx_idle         (ring_ctx_idle)
  );

  // Used-ring writer
  abx_cmpl u_cmpl (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_q_cfg            (q_cfg),
    .i_q_clear          (q_clear),
    .i_q_stop           (q_stop),
    .i_accept_valid     (accept_valid),
    .o_accept_ready     (accept_ready),
    .i_accept           (accept),
    .i_final_valid      (final_valid),
    .i_final            (final_result),
    .i_nn_valid         (nn_valid),
    .o_nn_ready         (nn_ready),
    .i_nn_qid           (nn_qid),
    .i_nn_set           (nn_set),
    .o_nn_done          (nn_done),
    .o_cw_valid         (cw_valid),
    .i_cw_ready         (cw_ready),
    .o_cw               (cw_req),
    .i_cwr_valid        (cwr_valid),
    .i_cwr              (cwr),
    .o_q_done_valid     (q_done_valid),
    .o_q_done_count     (q_done_count),
    .o_q_used_idx       (q_used_idx),
    .o_q_idle           (q_cmpl_idle),
    .o_qerr_valid       (cmpl_qerr_valid),
    .o_qerr             (cmpl_qerr)
  );

  // Tile sequencer
  abx_seq u_seq (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_disp_valid       (disp_valid),
    .i_disp_ctx         (disp_ctx),
    .o_disp_take        (disp_take),
    .i_job              (job),
    .o_ld_valid         (ld_valid),
    .i_ld_ready         (ld_open_ready),
    .o_ld               (ld_req),
    .i_ld_done_valid    (ld_done_valid),
    .i_ld_done_tag      (ld_done_tag),
    .o_pass_valid       (pass_valid),
    .i_feed_ready       (feed_pass_ready),
    .i_acc_ready        (acc_pass_ready),
    .o_pass             (pass),
    .i_pass_done_valid  (pass_done_valid),
    .i_pass_done_id     (pass_done_id),
    .i_pass_done_bad    (pass_done_bad),
    .i_stored_valid     (stored_valid),
    .i_stored_ctx       (stored_ctx),
    .i_vec_release_valid(vec_release_valid),
    .i_vec_release_half (vec_release_half),
    .i_ctx_abort        (ctx_abort),
    .i_ctx_read_shown   (ctx_read_shown),
    .o_ctx_idle         (seq_ctx_idle),
    .o_ctx_run          (ctx_run),
    .o_ctx_retry        (ctx_retry),
    .o_err_valid        (seq_err_valid),
    .o_err              (seq_err)
  );

  // Hold operand loads until the scratchpad clear has ended
  assign ld_open_valid = ld_valid && spad_ready;
  assign ld_open_ready = ld_ready && spad_ready;

  // Read engine
  abx_rdma u_rdma (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_m_axi_arvalid    (o_m_axi_arvalid),
    .i_m_axi_arready    (i_m_axi_arready),
    .o_m_axi_arid       (o_m_axi_arid),
    .o_m_axi_araddr     (o_m_axi_araddr),
    .o_m_axi_arlen      (o_m_axi_arlen),
    .o_m_axi_arsize     (o_m_axi_arsize),
    .o_m_axi_arburst    (o_m_axi_arburst),
    .o_m_axi_arcache    (o_m_axi_arcache),
    .o_m_axi_arprot     (o_m_axi_arprot),
    .o_m_axi_aruser     (o_m_axi_aruser),
    .i_m_axi_rvalid     (i_m_axi_rvalid),
    .o_m_axi_rready     (o_m_axi_rready),
    .i_m_axi_rid        (i_m_axi_rid),
    .i_m_axi_rdata      (i_m_axi_rdata),
    .i_m_axi_rresp      (i_m_axi_rresp),
    .i_m_axi_rlast      (i_m_axi_rlast),
    .i_ring_valid       (ring_rd_valid),
    .o_ring_ready       (ring_rd_ready),
    .i_ring_req         (ring_rd_req),
    .o_ring_rsp_valid   (ring_rsp_valid),
    .o_ring_rsp         (ring_rsp),
    .i_ld_valid         (ld_open_valid),
    .o_ld_ready         (ld_ready),
    .i_ld               (ld_req),
    .o_ld_done_valid    (ld_done_valid),
    .o_ld_done_tag      (ld_done_tag),
    .o_sp_valid         (sp_req_valid[SP_RDMA]),
    .i_sp_ready         (sp_req_ready[SP_RDMA]),
    .o_sp_req           (sp_req[SP_RDMA]),
    .i_ctx_abort        (ctx_abort),
    .i_q_kill           (q_kill),
    .o_err_valid        (rdma_err_valid),
    .o_err              (rdma_err),
    .o_q_busy           (q_rd_busy),
    .o_ctx_idle         (rdma_ctx_idle),
    .o_ctx_read_shown   (ctx_read_shown),
    .o_stray            (rdma_stray),
    .o_stray_id         (rdma_stray_id)
  );

  // Write engine
  abx_wdma u_wdma (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_m_axi_awvalid    (o_m_axi_awvalid),
    .i_m_axi_awready    (i_m_axi_awready),
    .o_m_axi_awid       (o_m_axi_awid),
    .o_m_axi_awaddr     (o_m_axi_awaddr),
    .o_m_axi_awlen      (o_m_axi_awlen),
    .o_m_axi_awsize     (o_m_axi_awsize),
    .o_m_axi_awburst    (o_m_axi_awburst),
    .o_m_axi_awcache    (o_m_axi_awcache),
    .o_m_axi_awprot     (o_m_axi_awprot),
    .o_m_axi_awuser     (o_m_axi_awuser),
    .o_m_axi_wvalid     (o_m_axi_wvalid),
    .i_m_axi_wready     (i_m_axi_wready),
    .o_m_axi_wdata      (o_m_axi_wdata),
    .o_m_axi_wstrb      (o_m_axi_wstrb),
    .o_m_axi_wlast      (o_m_axi_wlast),
    .i_m_axi_bvalid     (i_m_axi_bvalid),
    .o_m_axi_bready     (o_m_axi_bready),
    .i_m_axi_bid        (i_m_axi_bid),
    .i_m_axi_bresp      (i_m_axi_bresp),
    .i_rb_valid         (rb_valid),
    .o_rb_ready         (rb_ready),
    .i_rb               (rb),
    .o_slot_free_valid  (slot_free_valid),
    .o_slot_free        (slot_free),
    .o_sp_valid         (sp_req_valid[SP_WDMA]),
    .i_sp_ready         (sp_req_ready[SP_WDMA]),
    .o_sp_req           (sp_req[SP_WDMA]),
    .i_sp_rsp_valid     (sp_rsp_valid[SP_WDMA]),
    .i_sp_rsp           (sp_rsp[SP_WDMA]),
    .i_cw_valid         (cw_valid),
    .o_cw_ready         (cw_ready),
    .i_cw               (cw_req),
    .o_cwr_valid        (cwr_valid),
    .o_cwr              (cwr),
    .i_job              (job),
    .i_ctx_abort        (ctx_abort),
    .o_stored_valid     (stored_valid),
    .o_stored_ctx       (stored_ctx),
    .o_ctx_idle         (wdma_ctx_idle),
    .o_q_busy           (q_wr_busy),
    .o_err_valid        (wdma_err_valid),
    .o_err              (wdma_err),
    .o_stray            (wdma_stray),
    .o_stray_id         (wdma_stray_id)
  );

  // Scratchpad
  abx_spad u_spad (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_req_valid        (sp_req_valid),
    .o_req_ready        (sp_req_ready),
    .i_req              (sp_req),
    .o_rsp_valid        (sp_rsp_valid),
    .o_rsp              (sp_rsp),
    .i_scrub_en         (scrub_en),
    .i_scrub_interval   (scrub_interval),
    .o_scrub_pass       (scrub_pass),
    .o_scrub_corr       (cnt_scrub_corr),
    .o_scrub_uncorr     (cnt_scrub_uncorr),
    .o_ecc_corr         (cnt_ecc_corr),
    .o_ecc_uncorr       (cnt_ecc_uncorr),
    .o_ready            (spad_ready)
  );

  // Operand feeder
  abx_feed u_feed (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_pass_valid       (pass_valid),
    .o_pass_ready       (feed_pass_ready),
    .i_pass             (pass),
    .i_acc_ready        (acc_pass_ready),
    .o_spa_valid        (sp_req_valid[SP_FEED_A]),
    .i_spa_ready        (sp_req_ready[SP_FEED_A]),
    .o_spa_req          (sp_req[SP_FEED_A]),
    .i_spa_rsp_valid    (sp_rsp_valid[SP_FEED_A]),
    .i_spa_rsp          (sp_rsp[SP_FEED_A]),
    .o_spb_valid        (sp_req_valid[SP_FEED_B]),
    .i_spb_ready        (sp_req_ready[SP_FEED_B]),
    .o_spb_req          (sp_req[SP_FEED_B]),
    .i_spb_rsp_valid    (sp_rsp_valid[SP_FEED_B]),
    .i_spb_rsp          (sp_rsp[SP_FEED_B]),
    .o_spmx_valid       (sp_req_valid[SP_FEED_MX]),
    .i_spmx_ready       (sp_req_ready[SP_FEED_MX]),
    .o_spmx_req         (sp_req[SP_FEED_MX]),
    .i_spmx_rsp_valid   (sp_rsp_valid[SP_FEED_MX]),
    .i_spmx_rsp         (sp_rsp[SP_FEED_MX]),
    .o_a                (array_a),
    .o_b                (array_b),
    .o_bsum             (array_bsum),
    .o_mx_valid         (mx_valid),
    .o_mx               (mx_blk),
    .i_ctx_abort        (ctx_abort),
    .o_ctx_idle         (feed_ctx_idle),
    .o_skip_valid       (feed_skip_valid),
    .o_skip_seq         (feed_skip_seq),
    .o_err_valid        (feed_err_valid),
    .o_err              (feed_err),
    .o_busy             (array_busy)
  );

  // MAC array and check column
  abx_array u_array (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_a                (array_a),
    .i_b                (array_b),
    .i_bsum             (array_bsum),
    .o_drain            (array_drain),
    .o_chk              (array_chk),
    .o_err              (array_err)
  );

  // Accumulator lanes
  abx_acc u_acc (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_pass_valid       (pass_valid),
    .o_pass_ready       (acc_pass_ready),
    .i_pass             (pass),
    .i_feed_ready       (feed_pass_ready),
    .i_skip_valid       (feed_skip_valid),
    .i_skip_seq         (feed_skip_seq),
    .i_drain            (array_drain),
    .i_chk              (array_chk),
    .i_arr_err          (array_err),
    .i_mx_valid         (mx_valid),
    .i_mx               (mx_blk),
    .o_sp_valid         (sp_req_valid[SP_ACC]),
    .i_sp_ready         (sp_req_ready[SP_ACC]),
    .o_sp_req           (sp_req[SP_ACC]),
    .i_sp_rsp_valid     (sp_rsp_valid[SP_ACC]),
    .i_sp_rsp           (sp_rsp[SP_ACC]),
    .o_pre_valid        (sp_req_valid[SP_ACC_PRE]),
    .i_pre_ready        (sp_req_ready[SP_ACC_PRE]),
    .o_pre_req          (sp_req[SP_ACC_PRE]),
    .i_pre_rsp_valid    (sp_rsp_valid[SP_ACC_PRE]),
    .i_pre_rsp          (sp_rsp[SP_ACC_PRE]),
    .o_pass_done_valid  (pass_done_valid),
    .o_pass_done_id     (pass_done_id),
    .o_pass_done_bad    (pass_done_bad),
    .o_out_valid        (acc_out_valid),
    .i_out_ready        (acc_out_ready),
    .o_out              (acc_out),
    .i_ctx_abort        (ctx_abort),
    .o_ctx_idle         (acc_ctx_idle),
    .o_err_valid        (acc_err_valid),
    .o_err              (acc_err),
    .o_cnt_cksum        (cnt_cksum)
  );

  // Post-processing
  abx_post u_post (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_in_valid         (acc_out_valid),
    .o_in_ready         (acc_out_ready),
    .i_in               (acc_out),
    .i_job              (job),
    .o_sp_valid         (sp_req_valid[SP_POST]),
    .i_sp_ready         (sp_req_ready[SP_POST]),
    .o_sp_req           (sp_req[SP_POST]),
    .i_sp_rsp_valid     (sp_rsp_valid[SP_POST]),
    .i_sp_rsp           (sp_rsp[SP_POST]),
    .o_rb_valid         (rb_valid),
    .i_rb_ready         (rb_ready),
    .o_rb               (rb),
    .i_slot_free_valid  (slot_free_valid),
    .i_slot_free        (slot_free),
    .o_vec_release_valid(vec_release_valid),
    .o_vec_release_half (vec_release_half),
    .i_ctx_abort        (ctx_abort),
    .o_ctx_idle         (post_ctx_idle),
    .o_err_valid        (post_err_valid),
    .o_err              (post_err)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Note each context's first operand read on the memory port since its allocation
  logic [NUM_CTX-1:0] read_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_seen_r <= '0;
    end else begin
      read_seen_r <= (read_seen_r | ctx_read_shown) & ~ctx_release;
    end
  end

  // An operand read shows at the port for a busy context only
  assert property (ctx_read_shown != '0 |->
    o_m_axi_arvalid && int'(o_m_axi_arid) >= OPERAND_ID_BASE);
  assert property ((ctx_read_shown & ~ctx_busy) == '0);

  // The budget clock never runs for a context before its first operand read
  assert property ((ctx_run & ~(read_seen_r | ctx_read_shown)) == '0);
`endif

endmodule
