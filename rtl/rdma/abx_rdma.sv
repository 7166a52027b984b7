// Read engine

module abx_rdma
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_rdma_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_m_axi_arvalid,
    input  logic                          i_m_axi_arready,
    output logic         [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic         [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic         [           7:0] o_m_axi_arlen,
    output logic         [           2:0] o_m_axi_arsize,
    output logic         [           1:0] o_m_axi_arburst,
    output logic         [           3:0] o_m_axi_arcache,
    output logic         [           2:0] o_m_axi_arprot,
    output logic         [   QUEUE_W-1:0] o_m_axi_aruser,
    input  logic                          i_m_axi_rvalid,
    output logic                          o_m_axi_rready,
    input  logic         [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic         [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic         [           1:0] i_m_axi_rresp,
    input  logic                          i_m_axi_rlast,
    input  logic                          i_ring_valid,
    output logic                          o_ring_ready,
    input  ring_rd_req_t                  i_ring_req,
    output logic                          o_ring_rsp_valid,
    output ring_rd_rsp_t                  o_ring_rsp,
    input  logic                          i_ld_valid,
    output logic                          o_ld_ready,
    input  ld_req_t                       i_ld,
    output logic                          o_ld_done_valid,
    output logic         [  LD_TAG_W-1:0] o_ld_done_tag,
    output logic                          o_sp_valid,
    input  logic                          i_sp_ready,
    output sp_req_t                       o_sp_req,
    input  logic         [   NUM_CTX-1:0] i_ctx_abort,
    input  logic         [NUM_QUEUES-1:0] i_q_kill,
    output logic                          o_err_valid,
    output job_err_t                      o_err,
    output logic         [NUM_QUEUES-1:0] o_q_busy,
    output logic         [   NUM_CTX-1:0] o_ctx_idle,
    output logic         [   NUM_CTX-1:0] o_ctx_read_shown,
    output logic                          o_stray,
    output logic         [  AXI_ID_W-1:0] o_stray_id
);

  localparam int unsigned AR_W = AXI_ID_W + ADDR_LINE_W + 8 + QUEUE_W;
  localparam int unsigned R_W = AXI_ID_W + LINE_W + 2 + 1;

  // Load slots to the burst generators, one per queue
  logic      [ NUM_QUEUES-1:0]             gen_idle;
  logic      [ NUM_QUEUES-1:0]             req_valid;
  rd_req_t                                 req;
  logic      [   RD_SLOTS-1:0]             slot_live;
  logic      [    NUM_CTX-1:0]             ctx_live;

  // Bursts to tracker
  logic      [ NUM_QUEUES-1:0]             burst_valid;
  logic      [ NUM_QUEUES-1:0]             burst_ready;
  rd_burst_t [ NUM_QUEUES-1:0]             burst;
  logic                                    issue_valid;
  logic      [     SLOT_W-1:0]             issue_slot;
  logic      [    BEATS_W-1:0]             issue_lines;
  logic      [ NUM_QUEUES-1:0]             last_valid;
  logic      [ NUM_QUEUES-1:0][SLOT_W-1:0] last_slot;

  // AR and R between tracker and slices
  logic                                    ar_valid;
  logic                                    ar_ready;
  logic      [   AXI_ID_W-1:0]             ar_id;
  logic      [ADDR_LINE_W-1:0]             ar_line;
  logic      [            7:0]             ar_len;
  qid_t                                    ar_user;
  logic      [    ENTRY_W-1:0]             ar_entry;
  logic                                    ar_push;
  logic                                    ar_out_free;
  logic                                    ar_load;
  logic                                    ar_skid_r;
  logic      [    ENTRY_W-1:0]             ar_skid_entry_r;
  logic      [    ENTRY_W-1:0]             ar_load_entry;
  logic      [   AXI_ID_W-1:0]             ar_out_id;
  logic      [ADDR_LINE_W-1:0]             ar_out_line;
  qid_t                                    ar_out_user;
  logic                                    r_valid;
  logic                                    r_ready;
  logic      [   AXI_ID_W-1:0]             r_id;
  line_t                                   r_data;
  logic      [            1:0]             r_resp;
  logic                                    r_last;

  // Matched beats to the response path
  logic                                    credit_ok;
  logic                                    credit_take;
  logic                                    beat_valid;
  rd_beat_t                                beat;
  logic                                    line_valid;
  logic      [     SLOT_W-1:0]             line_slot;
  logic      [ NUM_QUEUES-1:0]             q_entries;
  logic      [    NUM_CTX-1:0]             resp_ctx_busy;
  logic      [ NUM_QUEUES-1:0]             resp_q_busy;

  // Register the abort and kill levels at the port, because they come from the lifecycle
  // unit across the block and fan out to every slot and entry. Slots, entries and counted
  // lines then see them one cycle late. Three uses keep the port level, each a short path
  // to a flop or to the ring port: a chain read allocated in that cycle is marked dead, a
  // line of a stopped job is not loaded for the scratchpad, and a ring response is held back.
  logic      [    NUM_CTX-1:0]             ctx_abort_r;
  logic      [ NUM_QUEUES-1:0]             q_kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_abort_r <= '0;
      q_kill_r    <= '0;
    end else begin
      ctx_abort_r <= i_ctx_abort;
      q_kill_r    <= i_q_kill;
    end
  end

  abx_rdma_slots u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ld_valid     (i_ld_valid),
      .o_ld_ready     (o_ld_ready),
      .i_ld           (i_ld),
      .o_ld_done_valid(o_ld_done_valid),
      .o_ld_done_tag  (o_ld_done_tag),
      .i_gen_idle     (gen_idle),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_issue_valid  (issue_valid),
      .i_issue_slot   (issue_slot),
      .i_issue_lines  (issue_lines),
      .i_last_valid   (last_valid),
      .i_last_slot    (last_slot),
      .i_line_valid   (line_valid),
      .i_line_slot    (line_slot),
      .i_ctx_abort    (ctx_abort_r),
      .i_q_kill       (q_kill_r),
      .o_slot_live    (slot_live),
      .o_ctx_live     (ctx_live)
  );

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_gen
    abx_rdma_gen u_gen (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req_valid  (req_valid[q]),
        .o_req_ready  (gen_idle[q]),
        .i_req        (req),
        .i_slot_live  (slot_live),
        .o_burst_valid(burst_valid[q]),
        .i_burst_ready(burst_ready[q]),
        .o_burst      (burst[q])
    );
  end

  abx_rdma_track u_track (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ring_valid    (i_ring_valid),
      .o_ring_ready    (o_ring_ready),
      .i_ring_req      (i_ring_req),
      .i_burst_valid   (burst_valid),
      .o_burst_ready   (burst_ready),
      .i_burst         (burst),
      .i_slot_live     (slot_live),
      .o_issue_valid   (issue_valid),
      .o_issue_slot    (issue_slot),
      .o_issue_lines   (issue_lines),
      .o_last_valid    (last_valid),
      .o_last_slot     (last_slot),
      .o_ar_valid      (ar_valid),
      .i_ar_ready      (ar_ready),
      .o_ar_id         (ar_id),
      .o_ar_line       (ar_line),
      .o_ar_len        (ar_len),
      .o_ar_user       (ar_user),
      .o_ar_entry      (ar_entry),
      .i_ar_load       (ar_load),
      .i_ar_load_skid  (ar_skid_r),
      .i_ar_load_entry (ar_load_entry),
      .o_ctx_read_shown(o_ctx_read_shown),
      .i_r_valid       (r_valid),
      .o_r_ready       (r_ready),
      .i_r_id          (r_id),
      .i_r_data        (r_data),
      .i_r_resp        (r_resp),
      .i_r_last        (r_last),
      .i_credit_ok     (credit_ok),
      .o_credit_take   (credit_take),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .i_ctx_abort     (ctx_abort_r),
      .i_q_kill        (q_kill_r),
      .i_ring_abort    (i_ctx_abort),
      .i_ring_kill     (i_q_kill),
      .o_q_entries     (q_entries),
      .o_stray         (o_stray),
      .o_stray_id      (o_stray_id)
  );

  abx_rdma_resp u_resp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_credit_take   (credit_take),
      .o_credit_ok     (credit_ok),
      .o_ring_rsp_valid(o_ring_rsp_valid),
      .o_ring_rsp      (o_ring_rsp),
      .o_err_valid     (o_err_valid),
      .o_err           (o_err),
      .o_sp_valid      (o_sp_valid),
      .i_sp_ready      (i_sp_ready),
      .o_sp_req        (o_sp_req),
      .o_line_valid    (line_valid),
      .o_line_slot     (line_slot),
      .i_ctx_abort     (ctx_abort_r),
      .i_q_kill        (q_kill_r),
      .i_port_abort    (i_ctx_abort),
      .i_port_kill     (i_q_kill),
      .o_ctx_busy      (resp_ctx_busy),
      .o_q_busy        (resp_q_busy)
  );

  // Register the AR channel
  abx_reg_slice #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_valid),
      .o_ready(ar_ready),
      .i_data ({ar_id, ar_line, ar_len, ar_user}),
      .o_valid(o_m_axi_arvalid),
      .i_ready(i_m_axi_arready),
      .o_data ({ar_out_id, ar_out_line, o_m_axi_arlen, ar_out_user})
  );

  // Follow which tracker entry the AR output register loads. This mirrors the slice's skid
  // entry, so that the tracker can report an operand read in the cycle it shows at the port.
  assign ar_push = ar_valid && ar_ready;
  assign ar_out_free = !o_m_axi_arvalid || i_m_axi_arready;
  assign ar_load = ar_out_free && (ar_skid_r || ar_push);
  assign ar_load_entry = ar_skid_r ? ar_skid_entry_r : ar_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_skid_r <= 1'b0;
    end else begin
      ar_skid_r <= !ar_out_free && (ar_skid_r || ar_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ar_skid_r) begin
      ar_skid_entry_r <= ar_entry;
    end
  end

  assign o_m_axi_arid = ar_out_id;
  assign o_m_axi_araddr = {ar_out_line, LINE_SHIFT'(0)};
  assign o_m_axi_aruser = ar_out_user;
  assign o_m_axi_arsize = 3'(LINE_SHIFT);
  assign o_m_axi_arburst = 2'b01;
  assign o_m_axi_arcache = 4'b0011;
  assign o_m_axi_arprot = 3'b000;

  // Register the R channel
  abx_reg_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_m_axi_rvalid),
      .o_ready(o_m_axi_rready),
      .i_data ({i_m_axi_rid, i_m_axi_rdata, i_m_axi_rresp, i_m_axi_rlast}),
      .o_valid(r_valid),
      .i_ready(r_ready),
      .o_data ({r_id, r_data, r_resp, r_last})
  );

  // Report idle contexts and busy queues
  assign o_ctx_idle = ~(ctx_live | resp_ctx_busy);
  assign o_q_busy   = q_entries | resp_q_busy;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (o_m_axi_arvalid |->
    (o_m_axi_araddr[11:0] >> LINE_SHIFT) + 12'(o_m_axi_arlen) < 12'(PAGE_LINES));

  // The mirror holds an entry exactly while the slice's skid does
  assert property (ar_skid_r |-> !ar_ready);
  assert property ($past(i_rst_n) && !ar_ready |-> ar_skid_r);

  // A load of the output register shows a new AR in the next cycle, and nothing else does
  logic ar_held_r;
  always_ff @(posedge i_clk) begin
    ar_held_r <= i_rst_n && o_m_axi_arvalid && !i_m_axi_arready;
  end
  assert property ($past(i_rst_n) |-> $past(ar_load) == (o_m_axi_arvalid && !ar_held_r));

  // An operand read is reported only in the first cycle its AR shows
  assert property (o_ctx_read_shown != '0 |->
    o_m_axi_arvalid && !ar_held_r && int'(o_m_axi_arid) >= OPERAND_ID_BASE);
`endif

endmodule
