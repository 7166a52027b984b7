// Test plan cover points

module abx_tb_cover #(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned ID_W = 4,
    parameter int unsigned USER_W = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_mem_rst_n,

    // Memory port
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [      ID_W-1:0] i_awid,
    input logic [    USER_W-1:0] i_awuser,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic                  i_wlast,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [           1:0] i_bresp,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic                  i_rvalid,
    input logic                  i_rready,
    input logic [      ID_W-1:0] i_rid,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,

    // Register port
    input logic                  i_axil_awvalid,
    input logic                  i_axil_awready,
    input logic                  i_axil_wvalid,
    input logic                  i_axil_wready,
    input logic                  i_axil_bvalid,
    input logic                  i_axil_bready,
    input logic [           1:0] i_axil_bresp,
    input logic                  i_axil_arvalid,
    input logic                  i_axil_arready,
    input logic                  i_axil_rvalid,
    input logic                  i_axil_rready,

    input logic [NUM_QUEUES-1:0] i_irq
);

  import abx_tb_regs_pkg::*;

  // Port limits of the specification
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;
  localparam int unsigned NUM_CTX = ABX_CONTEXTS;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned COUNT_W = 8;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Internal views, named after the top-level wires
  logic [NUM_QUEUES-1:0] q_reset_req;
  logic [NUM_QUEUES-1:0][15:0] q_last_avail;
  logic [NUM_QUEUES-1:0][15:0] q_used_idx;
  logic [NUM_QUEUES-1:0] q_clear;
  logic [NUM_QUEUES-1:0] q_needs_reset;
  logic [NUM_QUEUES-1:0] q_draining;
  logic [NUM_QUEUES-1:0] disp_valid;
  logic [NUM_QUEUES-1:0] disp_take;
  logic [NUM_QUEUES-1:0][CTX_W-1:0] disp_ctx;
  logic [NUM_CTX-1:0] ctx_busy;
  logic [NUM_CTX-1:0] ctx_run;
  logic [NUM_CTX-1:0] ctx_indirect;
  logic [NUM_CTX-1:0][USER_W-1:0] ctx_queue;
  logic [3:0] log_in_valid;
  logic [3:0][7:0] log_in_code;

  assign q_reset_req = abx_tb_top.u_dut.q_reset_req;
  assign q_last_avail = abx_tb_top.u_dut.q_last_avail;
  assign q_used_idx = abx_tb_top.u_dut.q_used_idx;
  assign q_clear = abx_tb_top.u_dut.q_clear;
  assign disp_valid = abx_tb_top.u_dut.disp_valid;
  assign disp_take = abx_tb_top.u_dut.disp_take;
  assign disp_ctx = abx_tb_top.u_dut.disp_ctx;
  assign ctx_busy = abx_tb_top.u_dut.ctx_busy;
  assign ctx_run = abx_tb_top.u_dut.ctx_run;
  assign ctx_indirect = abx_tb_top.u_dut.u_ring.u_walk.indirect_r;
  assign log_in_valid = abx_tb_top.u_dut.u_csr.log_in_valid;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign ctx_queue[c] = abx_tb_top.u_dut.job[c].qid;
  end

  for (genvar i = 0; i < 4; i++) begin : g_log
    assign log_in_code[i] = abx_tb_top.u_dut.u_csr.log_in[i].code;
  end

  // Queue state and interrupt causes as the register page sees them
  logic [NUM_QUEUES-1:0] irq_error;
  logic [NUM_QUEUES-1:0] irq_expired;
  logic [NUM_QUEUES-1:0] irq_count;
  logic [NUM_QUEUES-1:0] ack_meets_done;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign q_needs_reset[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.needs_reset;
    assign q_draining[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.active &&
        !abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.enable_r;
    assign irq_error[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.irq_error_r;
    assign irq_expired[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.expired_r;
    assign irq_count[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.irq_threshold_r != '0 &&
        abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.pending_r >=
        abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.irq_threshold_r;
    assign ack_meets_done[q] = abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.ack_r &&
        abx_tb_top.u_dut.u_csr.g_queue[q].u_queue.done_valid_r;
  end

  // Decode the finished job and its format word
  logic final_valid;
  logic [CTX_W-1:0] fin_ctx;
  logic [7:0] fin_code;
  logic [7:0] fin_detail;
  logic [7:0] fin_retries;
  logic [15:0] fin_fmt;
  logic [15:0] fin_k;
  logic fin_ok;

  assign final_valid = abx_tb_top.u_dut.final_valid;
  assign fin_ctx = abx_tb_top.u_dut.final_result.ctx;
  assign fin_code = abx_tb_top.u_dut.final_result.code;
  assign fin_detail = abx_tb_top.u_dut.final_result.detail;
  assign fin_retries = abx_tb_top.u_dut.final_result.retries;
  assign fin_fmt = abx_tb_top.u_dut.job[fin_ctx].cmd.fmt;
  assign fin_k = abx_tb_top.u_dut.job[fin_ctx].cmd.k;
  assign fin_ok = final_valid && fin_code == 8'(ABX_ST_OK);

  logic [1:0] fin_in;
  logic [1:0] fin_orient;
  logic [1:0] fin_out;
  logic [1:0] fin_act;

  assign fin_in = 2'((fin_fmt & 16'(ABX_FMT_IN_MASK)) >> ABX_FMT_IN_SHIFT);
  assign fin_orient = {|(fin_fmt & 16'(ABX_FMT_A_TRANS)), |(fin_fmt & 16'(ABX_FMT_B_TRANS))};
  assign fin_out = 2'((fin_fmt & 16'(ABX_FMT_OUT_MASK)) >> ABX_FMT_OUT_SHIFT);
  assign fin_act = 2'((fin_fmt & 16'(ABX_FMT_ACT_MASK)) >> ABX_FMT_ACT_SHIFT);

  // Track write bursts whose W beats are not all sent
  logic [USER_W-1:0] w_queue[$];
  logic [ID_W-1:0] w_id[$];
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] store_count;
  logic [NUM_QUEUES-1:0] store_open;

  always_ff @(posedge i_clk) begin
    logic [NUM_QUEUES-1:0][COUNT_W-1:0] count;
    count = store_count;
    if (!i_mem_rst_n) begin
      w_queue.delete();
      w_id.delete();
      count = '0;
    end else begin
      if (i_awvalid && i_awready) begin
        w_queue.push_back(i_awuser);
        w_id.push_back(i_awid);
        if (int'(i_awid) >= NUM_QUEUES) count[i_awuser] = count[i_awuser] + 1'b1;
      end
      if (i_wvalid && i_wready && i_wlast && w_queue.size() != 0) begin
        if (int'(w_id[0]) >= NUM_QUEUES) count[w_queue[0]] = count[w_queue[0]] - 1'b1;
        void'(w_queue.pop_front());
        void'(w_id.pop_front());
      end
    end
    store_count <= count;
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_store
    assign store_open[q] = store_count[q] != '0;
  end

  // Count outstanding transactions
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;
  logic [ID_W-1:0] last_rid;
  logic r_in_burst;

  always_ff @(posedge i_clk) begin
    if (!i_mem_rst_n) begin
      reads_open <= '0;
      writes_open <= '0;
      last_rid <= '0;
      r_in_burst <= 1'b0;
    end else begin
      reads_open <= reads_open + COUNT_W'(i_arvalid && i_arready) -
          COUNT_W'(i_rvalid && i_rready && i_rlast && reads_open != '0);
      writes_open <= writes_open + COUNT_W'(i_awvalid && i_awready) -
          COUNT_W'(i_bvalid && i_bready && writes_open != '0);
      if (i_rvalid && i_rready) begin
        last_rid <= i_rid;
        r_in_burst <= !i_rlast;
      end
    end
  end

  // Note register writes whose data came before the address
  logic axil_w_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axil_w_first <= 1'b0;
    end else if (i_axil_wvalid && i_axil_wready && !(i_axil_awvalid && i_axil_awready)) begin
      axil_w_first <= 1'b1;
    end else if (i_axil_awvalid && i_axil_awready) begin
      axil_w_first <= 1'b0;
    end
  end

  // Log events of the cycle by code
  function automatic logic log_event(longint unsigned code);
    for (int i = 0; i < 4; i++) begin
      if (log_in_valid[i] && log_in_code[i] == 8'(code)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Queue events of the cycle
  logic [NUM_QUEUES-1:0][15:0] last_avail_prev;
  logic [NUM_QUEUES-1:0][15:0] used_idx_prev;
  logic [NUM_QUEUES-1:0] needs_reset_prev;
  logic [NUM_QUEUES-1:0] avail_wrap;
  logic [NUM_QUEUES-1:0] used_wrap;
  logic [NUM_QUEUES-1:0] needs_reset_entry;
  logic [NUM_QUEUES-1:0] four_jobs;
  logic [NUM_QUEUES-1:0] running;
  logic [NUM_QUEUES-1:0] indirect_dispatch;

  always_ff @(posedge i_clk) begin
    last_avail_prev <= q_last_avail;
    used_idx_prev <= q_used_idx;
    needs_reset_prev <= q_needs_reset;
  end

  always_comb begin
    running = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_busy[c] && ctx_run[c]) running[ctx_queue[c]] = 1'b1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      avail_wrap[q] = last_avail_prev[q] == 16'hFFFF && q_last_avail[q] == 16'h0000 && !q_clear[q];
      used_wrap[q] = used_idx_prev[q] == 16'hFFFF && q_used_idx[q] == 16'h0000 && !q_clear[q];
      needs_reset_entry[q] = q_needs_reset[q] && !needs_reset_prev[q];
      four_jobs[q] = q_last_avail[q] - q_used_idx[q] == 16'(ABX_QUEUE_MAX_ACCEPTED);
      indirect_dispatch[q] = disp_valid[q] && disp_take[q] && ctx_indirect[disp_ctx[q]];
    end
  end

  // Match the finished job against package codes and formats
  function automatic logic finished(longint unsigned code);
    return final_valid && fin_code == 8'(code);
  endfunction

  function automatic logic finished_detail(longint unsigned code, int unsigned detail);
    return final_valid && fin_code == 8'(code) && fin_detail == 8'(detail);
  endfunction

  function automatic logic ok_orient(longint unsigned in_format, int unsigned orient);
    return fin_ok && fin_in == 2'(in_format) && fin_orient == 2'(orient);
  endfunction

  function automatic logic ok_convert(longint unsigned in_format, longint unsigned out_format);
    return fin_ok && fin_in == 2'(in_format) && fin_out == 2'(out_format);
  endfunction

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Status codes
  cp_status_ok : cover property (finished(ABX_ST_OK));
  cp_status_aborted : cover property (finished(ABX_ST_ABORTED));
  cp_status_budget : cover property (finished(ABX_ST_BUDGET));
  cp_status_checksum_retry : cover property (finished_detail(ABX_ST_CHECKSUM, 1));
  cp_status_checksum_parity : cover property (finished_detail(ABX_ST_CHECKSUM, 2));
  cp_status_poison : cover property (finished(ABX_ST_POISON));
  cp_status_read_error_cmd : cover property (finished_detail(ABX_ST_READ_ERROR, 1));
  cp_status_read_error_a : cover property (finished_detail(ABX_ST_READ_ERROR, 2));
  cp_status_read_error_b : cover property (finished_detail(ABX_ST_READ_ERROR, 3));
  cp_status_read_error_a_scale : cover property (finished_detail(ABX_ST_READ_ERROR, 4));
  cp_status_read_error_b_scale : cover property (finished_detail(ABX_ST_READ_ERROR, 5));
  cp_status_read_error_bias : cover property (finished_detail(ABX_ST_READ_ERROR, 6));
  cp_status_read_error_scale : cover property (finished_detail(ABX_ST_READ_ERROR, 7));
  cp_status_read_error_table : cover property (finished_detail(ABX_ST_READ_ERROR, 8));
  cp_status_write_error : cover property (finished(ABX_ST_WRITE_ERROR));
  cp_status_chain_index : cover property (finished(ABX_ST_CHAIN_INDEX));
  cp_status_chain_length : cover property (finished(ABX_ST_CHAIN_LENGTH));
  cp_status_chain_indirect : cover property (finished(ABX_ST_CHAIN_INDIRECT));
  cp_status_chain_direction : cover property (finished(ABX_ST_CHAIN_DIRECTION));
  cp_status_chain_short : cover property (finished(ABX_ST_CHAIN_SHORT));
  cp_status_chain_dbuf : cover property (finished(ABX_ST_CHAIN_DBUF));
  cp_status_cmd_align : cover property (finished(ABX_ST_CMD_ALIGN));
  cp_status_cmd_invalid_zero : cover property (finished_detail(ABX_ST_CMD_INVALID, 1));
  cp_status_cmd_invalid_reserved : cover property (finished_detail(ABX_ST_CMD_INVALID, 2));
  cp_status_cmd_invalid_act : cover property (finished_detail(ABX_ST_CMD_INVALID, 4));
  cp_status_cmd_invalid_int32 : cover property (finished_detail(ABX_ST_CMD_INVALID, 5));
  cp_status_cmd_invalid_lda : cover property (finished_detail(ABX_ST_CMD_INVALID, 6));
  cp_status_cmd_invalid_ldb : cover property (finished_detail(ABX_ST_CMD_INVALID, 7));
  cp_status_cmd_invalid_ldd : cover property (finished_detail(ABX_ST_CMD_INVALID, 8));
  cp_status_cmd_invalid_odd : cover property (finished_detail(ABX_ST_CMD_INVALID, 9));

  // Input formats and transposes of jobs that finish OK
  cp_int8_nn : cover property (ok_orient(ABX_IN_INT8, 0));
  cp_int8_nt : cover property (ok_orient(ABX_IN_INT8, 1));
  cp_int8_tn : cover property (ok_orient(ABX_IN_INT8, 2));
  cp_int8_tt : cover property (ok_orient(ABX_IN_INT8, 3));
  cp_int4_nn : cover property (ok_orient(ABX_IN_INT4, 0));
  cp_int4_nt : cover property (ok_orient(ABX_IN_INT4, 1));
  cp_int4_tn : cover property (ok_orient(ABX_IN_INT4, 2));
  cp_int4_tt : cover property (ok_orient(ABX_IN_INT4, 3));
  cp_e4m3_nn : cover property (ok_orient(ABX_IN_E4M3, 0));
  cp_e4m3_nt : cover property (ok_orient(ABX_IN_E4M3, 1));
  cp_e4m3_tn : cover property (ok_orient(ABX_IN_E4M3, 2));
  cp_e4m3_tt : cover property (ok_orient(ABX_IN_E4M3, 3));
  cp_mxfp4_nn : cover property (ok_orient(ABX_IN_MXFP4, 0));
  cp_mxfp4_nt : cover property (ok_orient(ABX_IN_MXFP4, 1));
  cp_mxfp4_tn : cover property (ok_orient(ABX_IN_MXFP4, 2));
  cp_mxfp4_tt : cover property (ok_orient(ABX_IN_MXFP4, 3));

  // Input and output formats of jobs that finish OK
  cp_int8_to_int32 : cover property (ok_convert(ABX_IN_INT8, ABX_OUT_INT32));
  cp_int8_to_int8 : cover property (ok_convert(ABX_IN_INT8, ABX_OUT_INT8));
  cp_int8_to_e4m3 : cover property (ok_convert(ABX_IN_INT8, ABX_OUT_E4M3));
  cp_int8_to_fp32 : cover property (ok_convert(ABX_IN_INT8, ABX_OUT_FP32));
  cp_int4_to_int32 : cover property (ok_convert(ABX_IN_INT4, ABX_OUT_INT32));
  cp_int4_to_int8 : cover property (ok_convert(ABX_IN_INT4, ABX_OUT_INT8));
  cp_int4_to_e4m3 : cover property (ok_convert(ABX_IN_INT4, ABX_OUT_E4M3));
  cp_int4_to_fp32 : cover property (ok_convert(ABX_IN_INT4, ABX_OUT_FP32));
  cp_e4m3_to_int8 : cover property (ok_convert(ABX_IN_E4M3, ABX_OUT_INT8));
  cp_e4m3_to_e4m3 : cover property (ok_convert(ABX_IN_E4M3, ABX_OUT_E4M3));
  cp_e4m3_to_fp32 : cover property (ok_convert(ABX_IN_E4M3, ABX_OUT_FP32));
  cp_mxfp4_to_int8 : cover property (ok_convert(ABX_IN_MXFP4, ABX_OUT_INT8));
  cp_mxfp4_to_e4m3 : cover property (ok_convert(ABX_IN_MXFP4, ABX_OUT_E4M3));
  cp_mxfp4_to_fp32 : cover property (ok_convert(ABX_IN_MXFP4, ABX_OUT_FP32));

  // Post steps and command options of jobs that finish OK
  cp_act_relu : cover property (fin_ok && fin_act == 2'(ABX_ACT_RELU));
  cp_act_clamp : cover property (fin_ok && fin_act == 2'(ABX_ACT_CLAMP));
  cp_bias_and_scale : cover property (fin_ok && |(fin_fmt & 16'(ABX_FMT_BIAS)) &&
                                      |(fin_fmt & 16'(ABX_FMT_SCALE)));
  cp_ordered : cover property (fin_ok && |(fin_fmt & 16'(ABX_FMT_ORDERED)));
  cp_mxfp4_k_partial_block : cover property (fin_ok && fin_in == 2'(ABX_IN_MXFP4) &&
                                             fin_k[4:0] != '0);
  cp_retried_ok : cover property (fin_ok && fin_retries != '0);
  cp_retry_poison : cover property (finished(ABX_ST_POISON) && fin_retries != '0);

  // Rings and chains
  cp_indirect_chain : cover property (|indirect_dispatch);
  cp_contexts_full : cover property (&ctx_busy);
  cp_queue_four_jobs : cover property (|four_jobs);
  cp_avail_idx_wrap : cover property (|avail_wrap);
  cp_used_idx_wrap : cover property (|used_wrap);

  // Queue lifecycle
  cp_needs_reset : cover property (|needs_reset_entry);
  cp_draining : cover property (|q_draining);
  cp_queue_reset_mid_job : cover property (|(q_reset_req & running));
  cp_queue_reset_mid_store : cover property (|(q_reset_req & store_open));
  cp_quiesce_idle : cover property (abx_tb_top.u_dut.quiesce && abx_tb_top.u_dut.idle);
  // The block reset alone, so only the memory reset may disable this one
  cp_block_reset_reads_open : cover property (@(posedge i_clk) disable iff (!i_mem_rst_n)
                                              $fell(i_rst_n) && reads_open != '0);

  // Error log
  cp_log_ring_corrupt : cover property (log_event(ABX_LOG_RING_CORRUPT));
  cp_log_ring_read_error : cover property (log_event(ABX_LOG_RING_READ_ERROR));
  cp_log_ring_write_error : cover property (log_event(ABX_LOG_RING_WRITE_ERROR));
  cp_log_enable_failed : cover property (log_event(ABX_LOG_ENABLE_FAILED));
  cp_log_reg_locked : cover property (log_event(ABX_LOG_REG_LOCKED));
  cp_log_stray_response : cover property (log_event(ABX_LOG_STRAY_RESPONSE));
  cp_log_not_returned : cover property (log_event(ABX_LOG_NOT_RETURNED));
  cp_log_events_meet : cover property ($countones(log_in_valid) > 1);
  cp_log_overflow : cover property (abx_tb_top.u_dut.u_csr.log_drop != '0);
  cp_log_pop_meets_overflow : cover property (abx_tb_top.u_dut.u_csr.log_pop &&
                                              abx_tb_top.u_dut.u_csr.log_drop != '0);

  // Interrupts
  cp_irq_by_count : cover property (|(i_irq & ~$past(i_irq) & $past(irq_count) &
                                      ~$past(irq_expired) & ~$past(irq_error)));
  cp_irq_by_timer : cover property (|(i_irq & ~$past(i_irq) & $past(irq_expired) &
                                      ~$past(irq_count) & ~$past(irq_error)));
  cp_irq_by_error : cover property (|(i_irq & ~$past(i_irq) & $past(irq_error)));
  cp_irq_ack_meets_completion : cover property (|ack_meets_done);

  // Scratchpad and checksum
  cp_tile_retry : cover property (abx_tb_top.u_dut.cnt_retry);
  cp_checksum_mismatch : cover property (abx_tb_top.u_dut.cnt_cksum);
  cp_ecc_corrected : cover property (abx_tb_top.u_dut.cnt_ecc_corr);
  cp_ecc_uncorrectable : cover property (abx_tb_top.u_dut.cnt_ecc_uncorr);
  cp_scrub_sweep : cover property (abx_tb_top.u_dut.scrub_pass);
  cp_scrub_corrected : cover property (abx_tb_top.u_dut.cnt_scrub_corr);

  // Memory port backpressure, errors and limits
  cp_aw_stall : cover property (i_awvalid && !i_awready);
  cp_w_stall : cover property (i_wvalid && !i_wready);
  cp_b_stall : cover property (i_bvalid && !i_bready);
  cp_ar_stall : cover property (i_arvalid && !i_arready);
  cp_r_stall : cover property (i_rvalid && !i_rready);
  cp_r_error : cover property (i_rvalid && i_rready && i_rresp[1]);
  cp_b_error : cover property (i_bvalid && i_bready && i_bresp[1]);
  cp_r_interleave : cover property (i_rvalid && i_rready && r_in_burst && i_rid != last_rid);
  cp_reads_at_limit : cover property (reads_open == COUNT_W'(MAX_READS));
  cp_writes_at_limit : cover property (writes_open == COUNT_W'(MAX_WRITES));

  // Register port backpressure and ordering
  cp_axil_aw_stall : cover property (i_axil_awvalid && !i_axil_awready);
  cp_axil_w_stall : cover property (i_axil_wvalid && !i_axil_wready);
  cp_axil_b_stall : cover property (i_axil_bvalid && !i_axil_bready);
  cp_axil_ar_stall : cover property (i_axil_arvalid && !i_axil_arready);
  cp_axil_r_stall : cover property (i_axil_rvalid && !i_axil_rready);
  cp_axil_w_before_aw : cover property (axil_w_first && i_axil_awvalid && i_axil_awready);
  cp_axil_slverr : cover property (i_axil_bvalid && i_axil_bready &&
                                   i_axil_bresp == RESP_SLVERR);

endmodule

bind abx_tb_top abx_tb_cover #(
    .NUM_QUEUES(NUM_QUEUES),
    .ID_W      (ID_W),
    .USER_W    (USER_W)
) u_cover (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_mem_rst_n   (mem_rst_n),
    .i_awvalid     (dut_awvalid),
    .i_awready     (dut_awready),
    .i_awid        (dut_awid),
    .i_awuser      (dut_awuser),
    .i_wvalid      (dut_wvalid),
    .i_wready      (dut_wready),
    .i_wlast       (dut_wlast),
    .i_bvalid      (dut_bvalid),
    .i_bready      (dut_bready),
    .i_bresp       (mem_bresp),
    .i_arvalid     (dut_arvalid),
    .i_arready     (dut_arready),
    .i_rvalid      (dut_rvalid),
    .i_rready      (dut_rready),
    .i_rid         (mem_rid),
    .i_rresp       (mem_rresp),
    .i_rlast       (mem_rlast),
    .i_axil_awvalid(axil_bus.awvalid),
    .i_axil_awready(axil_bus.awready),
    .i_axil_wvalid (axil_bus.wvalid),
    .i_axil_wready (axil_bus.wready),
    .i_axil_bvalid (axil_bus.bvalid),
    .i_axil_bready (axil_bus.bready),
    .i_axil_bresp  (axil_bus.bresp),
    .i_axil_arvalid(axil_bus.arvalid),
    .i_axil_arready(axil_bus.arready),
    .i_axil_rvalid (axil_bus.rvalid),
    .i_axil_rready (axil_bus.rready),
    .i_irq         (irq)
);
