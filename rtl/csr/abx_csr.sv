// Register file

module abx_csr
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_s_axil_awvalid,
    output logic                                   o_s_axil_awready,
    input  logic      [      CSR_ADDR_W-1:0]       i_s_axil_awaddr,
    input  logic      [                 2:0]       i_s_axil_awprot,
    input  logic                                   i_s_axil_wvalid,
    output logic                                   o_s_axil_wready,
    input  logic      [                31:0]       i_s_axil_wdata,
    input  logic      [                 3:0]       i_s_axil_wstrb,
    output logic                                   o_s_axil_bvalid,
    input  logic                                   i_s_axil_bready,
    output logic      [                 1:0]       o_s_axil_bresp,
    input  logic                                   i_s_axil_arvalid,
    output logic                                   o_s_axil_arready,
    input  logic      [      CSR_ADDR_W-1:0]       i_s_axil_araddr,
    input  logic      [                 2:0]       i_s_axil_arprot,
    output logic                                   o_s_axil_rvalid,
    input  logic                                   i_s_axil_rready,
    output logic      [                31:0]       o_s_axil_rdata,
    output logic      [                 1:0]       o_s_axil_rresp,
    output q_cfg_t    [      NUM_QUEUES-1:0]       o_q_cfg,
    output logic      [      NUM_QUEUES-1:0]       o_q_doorbell,
    output logic      [      NUM_QUEUES-1:0]       o_q_reset_req,
    input  logic      [      NUM_QUEUES-1:0]       i_q_locked,
    input  logic      [      NUM_QUEUES-1:0]       i_q_force_disable,
    input  q_status_t [      NUM_QUEUES-1:0]       i_q_status,
    input  logic      [      NUM_QUEUES-1:0][15:0] i_q_last_avail,
    input  logic      [      NUM_QUEUES-1:0][15:0] i_q_used_idx,
    input  logic      [      NUM_QUEUES-1:0]       i_q_done_valid,
    input  logic      [      NUM_QUEUES-1:0][ 2:0] i_q_done_count,
    input  logic      [      NUM_QUEUES-1:0]       i_q_error,
    output logic      [      NUM_QUEUES-1:0]       o_irq,
    output logic                                   o_quiesce,
    input  logic                                   i_idle,
    input  logic                                   i_log_valid,
    output logic                                   o_log_ready,
    input  err_log_t                               i_log,
    input  logic                                   i_cnt_ecc_corr,
    input  logic                                   i_cnt_ecc_uncorr,
    input  logic                                   i_cnt_cksum,
    input  logic                                   i_cnt_retry,
    input  logic                                   i_stray_r_valid,
    input  logic      [        AXI_ID_W-1:0]       i_stray_r_id,
    input  logic                                   i_stray_b_valid,
    input  logic      [        AXI_ID_W-1:0]       i_stray_b_id,
    input  logic                                   i_spad_ready,
    output logic                                   o_scrub_en,
    output logic      [SCRUB_INTERVAL_W-1:0]       o_scrub_interval,
    input  logic                                   i_scrub_pass,
    input  logic                                   i_cnt_scrub_corr,
    input  logic                                   i_cnt_scrub_uncorr,
    input  logic                                   i_array_busy
);

  // Global register offsets
  localparam logic [11:0] OFF_ID = 12'h000;
  localparam logic [11:0] OFF_VERSION = 12'h004;
  localparam logic [11:0] OFF_BUILD0 = 12'h008;
  localparam logic [11:0] OFF_BUILD1 = 12'h00C;
  localparam logic [11:0] OFF_CTRL = 12'h010;
  localparam logic [11:0] OFF_STATUS = 12'h014;
  localparam logic [11:0] OFF_ERR_INFO = 12'h020;
  localparam logic [11:0] OFF_ERR_ADDR_LO = 12'h024;
  localparam logic [11:0] OFF_ERR_ADDR_HI = 12'h028;
  localparam logic [11:0] OFF_ERR_POP = 12'h02C;
  localparam logic [11:0] OFF_ERR_OVERFLOW = 12'h030;
  localparam logic [11:0] OFF_ECC_CORRECTED = 12'h040;
  localparam logic [11:0] OFF_ECC_UNCORRECTABLE = 12'h044;
  localparam logic [11:0] OFF_CSUM_MISMATCH = 12'h048;
  localparam logic [11:0] OFF_TILE_RETRY = 12'h04C;
  localparam logic [11:0] OFF_STRAY_RESPONSE = 12'h050;
  localparam logic [11:0] OFF_SCRUB_CTRL = 12'h060;
  localparam logic [11:0] OFF_SCRUB_COUNT = 12'h064;
  localparam logic [11:0] OFF_SCRUB_CORRECTED = 12'h068;
  localparam logic [11:0] OFF_SCRUB_UNCORRECTABLE = 12'h06C;
  localparam logic [11:0] OFF_ARRAY_BUSY_LO = 12'h070;
  localparam logic [11:0] OFF_ARRAY_BUSY_HI = 12'h074;

  // Identification values
  localparam logic [31:0] ID_VALUE = 32'h4142_5831;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [3:0] FORMATS = FP_ENABLE ? 4'b1111 : 4'b0011;
  localparam logic [31:0] BUILD0_VALUE = {
    8'd0, FORMATS, 4'(NUM_QUEUES), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)
  };
  localparam logic [31:0] BUILD1_VALUE = {16'(AXI_DATA_W), 16'(SPAD_BYTES / 1024)};

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned COUNTER_INC_W = 3;
  localparam int unsigned LOG_INPUTS = 4;
  localparam int unsigned LOG_DROP_W = $clog2(LOG_INPUTS + 1);
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_MIN = SCRUB_INTERVAL_W'(16);
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = SCRUB_INTERVAL_W'(4096);
  localparam int unsigned BUSY_W = 64;
  localparam int unsigned BUSY_LOW_W = 16;

  // Counter slots
  localparam int unsigned CNT_OVERFLOW = 0;
  localparam int unsigned CNT_ECC_CORR = 1;
  localparam int unsigned CNT_ECC_UNCORR = 2;
  localparam int unsigned CNT_CKSUM = 3;
  localparam int unsigned CNT_RETRY = 4;
  localparam int unsigned CNT_STRAY = 5;
  localparam int unsigned CNT_SCRUB_CORR = 6;
  localparam int unsigned CNT_SCRUB_UNCORR = 7;

  // Error log inputs, in the order they are placed in one cycle
  localparam int unsigned LOG_OWN = 0;
  localparam int unsigned LOG_RAS = 1;
  localparam int unsigned LOG_STRAY_B = 2;
  localparam int unsigned LOG_STRAY_R = 3;

  // The protection bits and the byte lane of the address are ignored by the specification
  logic unused_axil;
  assign unused_axil = ^{i_s_axil_awprot, i_s_axil_arprot, i_s_axil_awaddr[1:0],
                         i_s_axil_araddr[1:0]};

  // Write channel
  logic aw_held_r;
  logic [CSR_ADDR_W-1:2] aw_addr_r;
  logic w_held_r;
  logic [31:0] w_data_r;
  logic [3:0] w_strb_r;
  logic b_valid_r;
  logic [1:0] b_resp_r;
  logic aw_fire;
  logic w_fire;
  logic write_go;
  logic [3:0] write_strb_in;

  // Accepted write, carried out in the next cycle
  logic write_valid_r;
  logic [CSR_ADDR_W-1:2] write_addr_r;
  logic [31:0] write_data_r;
  logic write_full_r;
  logic write_en;
  logic [3:0] write_page;
  logic [11:0] write_offset;
  logic [31:0] write_data;
  logic write_global;

  assign o_s_axil_awready = i_rst_n && !aw_held_r && !b_valid_r;
  assign o_s_axil_wready = i_rst_n && !w_held_r && !b_valid_r;
  assign o_s_axil_bvalid = i_rst_n && b_valid_r;
  assign o_s_axil_bresp = b_resp_r;

  assign aw_fire = i_s_axil_awvalid && o_s_axil_awready;
  assign w_fire = i_s_axil_wvalid && o_s_axil_wready;

  // Reads and writes both act one cycle after their handshakes, so a read still sees the
  // contents from before a write accepted in the same cycle, as at the port
  assign write_go = (aw_held_r || aw_fire) && (w_held_r || w_fire);
  assign write_strb_in = w_held_r ? w_strb_r : i_s_axil_wstrb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r <= 1'b0;
      w_data_r <= '0;
      w_strb_r <= '0;
      b_valid_r <= 1'b0;
      b_resp_r <= RESP_OKAY;
      write_valid_r <= 1'b0;
      write_addr_r <= '0;
      write_data_r <= '0;
      write_full_r <= 1'b0;
    end else begin
      if (aw_fire && !write_go) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_s_axil_awaddr[CSR_ADDR_W-1:2];
      end else if (write_go) begin
        aw_held_r <= 1'b0;
      end
      if (w_fire && !write_go) begin
        w_held_r <= 1'b1;
        w_data_r <= i_s_axil_wdata;
        w_strb_r <= i_s_axil_wstrb;
      end else if (write_go) begin
        w_held_r <= 1'b0;
      end
      if (write_go) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= (write_strb_in == 4'hF) ? RESP_OKAY : RESP_SLVERR;
      end else if (i_s_axil_bready) begin
        b_valid_r <= 1'b0;
      end

      write_valid_r <= write_go;
      if (write_go) begin
        write_addr_r <= aw_held_r ? aw_addr_r : i_s_axil_awaddr[CSR_ADDR_W-1:2];
        write_data_r <= w_held_r ? w_data_r : i_s_axil_wdata;
        write_full_r <= write_strb_in == 4'hF;
      end
    end
  end

  // Partial-strobe writes change nothing
  assign write_en = write_valid_r && write_full_r;
  assign write_page = write_addr_r[15:12];
  assign write_offset = {write_addr_r[11:2], 2'b00};
  assign write_data = write_data_r;
  assign write_global = write_en && write_page == '0;

  // Read channel
  logic r_valid_r;
  logic [31:0] r_data_r;
  logic ar_fire;
  logic read_pend_r;
  logic [CSR_ADDR_W-1:2] read_addr_r;
  logic [3:0] read_page;
  logic [11:0] read_offset;
  logic read_global;
  logic [31:0] read_data;

  assign o_s_axil_arready = i_rst_n && !read_pend_r && !r_valid_r;
  assign o_s_axil_rvalid = i_rst_n && r_valid_r;
  assign o_s_axil_rdata = r_data_r;
  assign o_s_axil_rresp = RESP_OKAY;

  assign ar_fire = i_s_axil_arvalid && o_s_axil_arready;
  assign read_page = read_addr_r[15:12];
  assign read_offset = {read_addr_r[11:2], 2'b00};
  assign read_global = read_page == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pend_r <= 1'b0;
      read_addr_r <= '0;
      r_valid_r <= 1'b0;
      r_data_r <= '0;
    end else begin
      read_pend_r <= ar_fire;
      if (ar_fire) begin
        read_addr_r <= i_s_axil_araddr[CSR_ADDR_W-1:2];
      end
      if (read_pend_r) begin
        r_valid_r <= 1'b1;
        r_data_r  <= read_data;
      end else if (i_s_axil_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  // Global control and scrub registers
  logic quiesce_r;
  logic quiesce_release;
  logic scrub_en_r;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_r;
  logic [31:0] scrub_count_r;

  assign quiesce_release = write_global && write_offset == OFF_CTRL && quiesce_r && !write_data[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_r <= 1'b0;
      scrub_en_r <= 1'b1;
      scrub_interval_r <= SCRUB_INTERVAL_RESET;
      scrub_count_r <= '0;
    end else begin
      if (write_global && write_offset == OFF_CTRL) begin
        quiesce_r <= write_data[0];
      end
      if (write_global && write_offset == OFF_SCRUB_CTRL) begin
        scrub_en_r <= write_data[0];
        scrub_interval_r <= write_data[31:8];
      end
      if (i_scrub_pass) begin
        scrub_count_r <= scrub_count_r + 1'b1;
      end
    end
  end

  assign o_quiesce = quiesce_r;
  assign o_scrub_en = scrub_en_r;

  // Raise short intervals to 16 cycles
  assign o_scrub_interval = (scrub_interval_r < SCRUB_INTERVAL_MIN) ? SCRUB_INTERVAL_MIN :
      scrub_interval_r;

  // Queue pages
  logic [NUM_QUEUES-1:0] queue_we;
  logic [NUM_QUEUES-1:0][31:0] queue_rdata;
  logic [NUM_QUEUES-1:0] queue_event;
  logic [NUM_QUEUES-1:0][7:0] queue_event_code;
  logic [NUM_QUEUES-1:0][15:0] queue_event_head;
  logic [NUM_QUEUES-1:0] log_taken;
  logic [NUM_QUEUES-1:0] irq;
  logic log_push_ras;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign queue_we[q]  = write_en && write_page == 4'(q + 1);
    assign log_taken[q] = log_push_ras && i_log.qid == qid_t'(q);

    abx_csr_queue u_queue (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_we             (queue_we[q]),
        .i_waddr          (write_offset),
        .i_wdata          (write_data),
        .i_raddr          (read_offset),
        .o_rdata          (queue_rdata[q]),
        .i_quiesce_release(quiesce_release),
        .o_cfg            (o_q_cfg[q]),
        .o_doorbell       (o_q_doorbell[q]),
        .o_reset_req      (o_q_reset_req[q]),
        .i_locked         (i_q_locked[q]),
        .i_force_disable  (i_q_force_disable[q]),
        .i_status         (i_q_status[q]),
        .i_last_avail     (i_q_last_avail[q]),
        .i_used_idx       (i_q_used_idx[q]),
        .i_done_valid     (i_q_done_valid[q]),
        .i_done_count     (i_q_done_count[q]),
        .i_error          (i_q_error[q]),
        .i_log_taken      (log_taken[q]),
        .o_event_valid    (queue_event[q]),
        .o_event_code     (queue_event_code[q]),
        .o_event_head     (queue_event_head[q]),
        .o_irq            (irq[q])
    );
  end

  assign o_irq = i_rst_n ? irq : '0;

  // Error log, taking an own event, an upstream entry and two strays in the same cycle
  logic own_valid;
  err_log_t own_entry;
  logic [LOG_INPUTS-1:0] log_in_valid;
  err_log_t [LOG_INPUTS-1:0] log_in;
  logic log_valid;
  err_log_t log_out;
  logic log_pop;
  logic [LOG_DROP_W-1:0] log_drop;

  always_comb begin
    own_valid = 1'b0;
    own_entry = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (queue_event[q]) begin
        own_valid = 1'b1;
        own_entry.qid = qid_t'(q);
        own_entry.code = queue_event_code[q];
        own_entry.head = queue_event_head[q];
      end
    end
  end

  assign o_log_ready = i_rst_n;
  assign log_push_ras = i_log_valid && o_log_ready;
  assign log_pop = write_global && write_offset == OFF_ERR_POP;

  // Stray responses belong to no queue, and HEAD carries the channel and the ID
  always_comb begin
    log_in_valid = '0;
    log_in = '0;
    log_in_valid[LOG_OWN] = own_valid;
    log_in[LOG_OWN] = own_entry;
    log_in_valid[LOG_RAS] = log_push_ras;
    log_in[LOG_RAS] = i_log;
    log_in_valid[LOG_STRAY_B] = i_stray_b_valid;
    log_in[LOG_STRAY_B].code = LOG_STRAY_RESPONSE;
    log_in[LOG_STRAY_B].head = {11'd0, 1'b1, i_stray_b_id};
    log_in_valid[LOG_STRAY_R] = i_stray_r_valid;
    log_in[LOG_STRAY_R].code = LOG_STRAY_RESPONSE;
    log_in[LOG_STRAY_R].head = {11'd0, 1'b0, i_stray_r_id};
  end

  abx_csr_log #(
      .DEPTH (LOG_DEPTH),
      .INPUTS(LOG_INPUTS),
      .DROP_W(LOG_DROP_W)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_in_valid),
      .i_entry(log_in),
      .i_pop  (log_pop),
      .o_valid(log_valid),
      .o_entry(log_out),
      .o_drop (log_drop)
  );

  // Read-clear counters
  logic [COUNTERS-1:0][COUNTER_INC_W-1:0] counter_inc;
  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0][31:0] counter_value;
  logic [COUNTERS-1:0][11:0] counter_offset;

  assign counter_inc[CNT_OVERFLOW] = COUNTER_INC_W'(log_drop);
  assign counter_inc[CNT_ECC_CORR] = COUNTER_INC_W'(i_cnt_ecc_corr);
  assign counter_inc[CNT_ECC_UNCORR] = COUNTER_INC_W'(i_cnt_ecc_uncorr);
  assign counter_inc[CNT_CKSUM] = COUNTER_INC_W'(i_cnt_cksum);
  assign counter_inc[CNT_RETRY] = COUNTER_INC_W'(i_cnt_retry);
  assign counter_inc[CNT_STRAY] = COUNTER_INC_W'(i_stray_r_valid) + COUNTER_INC_W'(i_stray_b_valid);
  assign counter_inc[CNT_SCRUB_CORR] = COUNTER_INC_W'(i_cnt_scrub_corr);
  assign counter_inc[CNT_SCRUB_UNCORR] = COUNTER_INC_W'(i_cnt_scrub_uncorr);

  assign counter_offset[CNT_OVERFLOW] = OFF_ERR_OVERFLOW;
  assign counter_offset[CNT_ECC_CORR] = OFF_ECC_CORRECTED;
  assign counter_offset[CNT_ECC_UNCORR] = OFF_ECC_UNCORRECTABLE;
  assign counter_offset[CNT_CKSUM] = OFF_CSUM_MISMATCH;
  assign counter_offset[CNT_RETRY] = OFF_TILE_RETRY;
  assign counter_offset[CNT_STRAY] = OFF_STRAY_RESPONSE;
  assign counter_offset[CNT_SCRUB_CORR] = OFF_SCRUB_CORRECTED;
  assign counter_offset[CNT_SCRUB_UNCORR] = OFF_SCRUB_UNCORRECTABLE;

  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter
    assign counter_clear[n] = read_pend_r && read_global && read_offset == counter_offset[n];

    abx_csr_counter #(
        .WIDTH(32),
        .INC_W(COUNTER_INC_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_inc  (counter_inc[n]),
        .i_clear(counter_clear[n]),
        .o_value(counter_value[n])
    );
  end

  // Array busy cycles. The input is registered first, because it comes from the feeder
  // across the block. The upper bits are incremented from their register alone and
  // selected by the wrap of the low bits, so no carry runs the whole count in one cycle.
  logic busy_in_r;
  logic [BUSY_LOW_W-1:0] busy_low_r;
  logic [BUSY_W-1:BUSY_LOW_W] busy_high_r;
  logic [BUSY_W-1:BUSY_LOW_W] busy_high_inc;
  logic busy_wrap;
  logic [BUSY_W-1:0] busy_count;
  logic [31:0] busy_hi_copy_r;
  logic busy_lo_read;

  assign busy_wrap = busy_in_r && (&busy_low_r);
  assign busy_high_inc = busy_high_r + 1'b1;
  assign busy_count = {busy_high_r, busy_low_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_in_r   <= 1'b0;
      busy_low_r  <= '0;
      busy_high_r <= '0;
    end else begin
      busy_in_r  <= i_array_busy;
      busy_low_r <= busy_low_r + BUSY_LOW_W'(busy_in_r);
      if (busy_wrap) begin
        busy_high_r <= busy_high_inc;
      end
    end
  end

  // Copy the upper word when the lower one is read, so the pair is one count
  assign busy_lo_read = read_pend_r && read_global && read_offset == OFF_ARRAY_BUSY_LO;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_hi_copy_r <= '0;
    end else if (busy_lo_read) begin
      busy_hi_copy_r <= busy_count[63:32];
    end
  end

  // Global read data
  logic [31:0] global_rdata;

  always_comb begin
    global_rdata = '0;
    case (read_offset)
      OFF_ID: global_rdata = ID_VALUE;
      OFF_VERSION: global_rdata = VERSION_VALUE;
      OFF_BUILD0: global_rdata = BUILD0_VALUE;
      OFF_BUILD1: global_rdata = BUILD1_VALUE;
      OFF_CTRL: global_rdata = {31'd0, quiesce_r};
      OFF_STATUS: global_rdata = {30'd0, i_spad_ready, i_idle};
      OFF_ERR_INFO: global_rdata = {log_out.head, log_valid, 4'd0, 3'(log_out.qid), log_out.code};
      OFF_ERR_ADDR_LO: global_rdata = log_out.addr[31:0];
      OFF_ERR_ADDR_HI: global_rdata = log_out.addr[63:32];
      OFF_ERR_OVERFLOW: global_rdata = counter_value[CNT_OVERFLOW];
      OFF_ECC_CORRECTED: global_rdata = counter_value[CNT_ECC_CORR];
      OFF_ECC_UNCORRECTABLE: global_rdata = counter_value[CNT_ECC_UNCORR];
      OFF_CSUM_MISMATCH: global_rdata = counter_value[CNT_CKSUM];
      OFF_TILE_RETRY: global_rdata = counter_value[CNT_RETRY];
      OFF_STRAY_RESPONSE: global_rdata = counter_value[CNT_STRAY];
      OFF_SCRUB_CTRL: global_rdata = {scrub_interval_r, 7'd0, scrub_en_r};
      OFF_SCRUB_COUNT: global_rdata = scrub_count_r;
      OFF_SCRUB_CORRECTED: global_rdata = counter_value[CNT_SCRUB_CORR];
      OFF_SCRUB_UNCORRECTABLE: global_rdata = counter_value[CNT_SCRUB_UNCORR];
      OFF_ARRAY_BUSY_LO: global_rdata = busy_count[31:0];
      OFF_ARRAY_BUSY_HI: global_rdata = busy_hi_copy_r;
      default: global_rdata = '0;
    endcase
  end

  // Select the page; pages past the last queue read as zero
  always_comb begin
    read_data = '0;
    if (read_global) begin
      read_data = global_rdata;
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (read_page == 4'(q + 1)) begin
        read_data = queue_rdata[q];
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Response channels hold until taken
  assert property (o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));
  assert property (o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));
  // One write and one read at a time
  assert property (write_go |-> !b_valid_r && !write_valid_r);
  assert property (ar_fire |-> !r_valid_r && !read_pend_r);
  // At most one own event a cycle
  assert property ($onehot0(queue_event));
  // The busy count moves by the registered input and never goes back
  assert property (busy_count == $past(busy_count) + BUSY_W'($past(busy_in_r)));
  // The upper copy changes only on a read of the lower word
  assert property (!$past(busy_lo_read) |-> $stable(busy_hi_copy_r));
`endif

endmodule
