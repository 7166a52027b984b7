// Register block unit testbench
//
// Expected values below are typed from the register tables of the interface
// specification. A behavioural queue-lifecycle model stands in for abx_ras.

module tb_csr;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int unsigned NQ = NUM_QUEUES;

  // Global offsets and values from the specification
  localparam bit [15:0] G_ID = 16'h000;
  localparam bit [15:0] G_VERSION = 16'h004;
  localparam bit [15:0] G_BUILD0 = 16'h008;
  localparam bit [15:0] G_BUILD1 = 16'h00C;
  localparam bit [15:0] G_CTRL = 16'h010;
  localparam bit [15:0] G_STATUS = 16'h014;
  localparam bit [15:0] G_ERR_INFO = 16'h020;
  localparam bit [15:0] G_ERR_ADDR_LO = 16'h024;
  localparam bit [15:0] G_ERR_ADDR_HI = 16'h028;
  localparam bit [15:0] G_ERR_POP = 16'h02C;
  localparam bit [15:0] G_ERR_OVERFLOW = 16'h030;
  localparam bit [15:0] G_ECC_CORRECTED = 16'h040;
  localparam bit [15:0] G_ECC_UNCORRECTABLE = 16'h044;
  localparam bit [15:0] G_CSUM_MISMATCH = 16'h048;
  localparam bit [15:0] G_TILE_RETRY = 16'h04C;
  localparam bit [15:0] G_STRAY_RESPONSE = 16'h050;
  localparam bit [15:0] G_SCRUB_CTRL = 16'h060;
  localparam bit [15:0] G_SCRUB_COUNT = 16'h064;
  localparam bit [15:0] G_SCRUB_CORRECTED = 16'h068;
  localparam bit [15:0] G_SCRUB_UNCORRECTABLE = 16'h06C;
  localparam bit [15:0] G_ARRAY_BUSY_LO = 16'h070;
  localparam bit [15:0] G_ARRAY_BUSY_HI = 16'h074;

  localparam bit [15:0] Q_DESC_LO = 16'h000;
  localparam bit [15:0] Q_DESC_HI = 16'h004;
  localparam bit [15:0] Q_AVAIL_LO = 16'h008;
  localparam bit [15:0] Q_AVAIL_HI = 16'h00C;
  localparam bit [15:0] Q_USED_LO = 16'h010;
  localparam bit [15:0] Q_USED_HI = 16'h014;
  localparam bit [15:0] Q_SIZE = 16'h018;
  localparam bit [15:0] Q_CTRL = 16'h020;
  localparam bit [15:0] Q_DOORBELL = 16'h024;
  localparam bit [15:0] Q_STATUS = 16'h028;
  localparam bit [15:0] Q_IRQ_CTRL = 16'h030;
  localparam bit [15:0] Q_IRQ_TIMER = 16'h034;
  localparam bit [15:0] Q_IRQ_STATUS = 16'h038;
  localparam bit [15:0] Q_IRQ_ACK = 16'h03C;
  localparam bit [15:0] Q_LAST_AVAIL = 16'h040;
  localparam bit [15:0] Q_USED_IDX = 16'h044;

  localparam bit [31:0] ST_ENABLED = 32'h01;
  localparam bit [31:0] ST_ACTIVE = 32'h02;
  localparam bit [31:0] ST_NEEDS_RESET = 32'h04;
  localparam bit [31:0] ST_RESETTING = 32'h08;
  localparam bit [31:0] ST_RESET_DONE = 32'h10;
  localparam bit [31:0] ST_ENABLE_FAILED = 32'h20;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  function automatic bit [15:0] qpage(int q, bit [15:0] offset);
    return 16'(16'h1000 * (q + 1)) + offset;
  endfunction

  // BUILD values from the specification's build table
  function automatic bit [31:0] spec_build0();
    if (BUILD_NAME == "server") return 32'h00F8_2040;
    if (BUILD_NAME == "edge") return 32'h0034_1020;
    return {8'd0, 4'b1111, 4'(NUM_QUEUES), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)};
  endfunction

  function automatic bit [31:0] spec_build1();
    if (BUILD_NAME == "server") return 32'h0200_0400;
    if (BUILD_NAME == "edge") return 32'h0100_0100;
    return {16'(AXI_DATA_W), 16'(SPAD_BYTES / 1024)};
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;

  // Unit side
  q_cfg_t [NQ-1:0] q_cfg;
  logic [NQ-1:0] q_doorbell;
  logic [NQ-1:0] q_reset_req;
  logic [NQ-1:0] q_locked;
  logic [NQ-1:0] q_force_disable;
  q_status_t [NQ-1:0] q_status;
  logic [NQ-1:0][15:0] q_last_avail = '0;
  logic [NQ-1:0][15:0] q_used_idx = '0;
  logic [NQ-1:0] q_done_valid = '0;
  logic [NQ-1:0][2:0] q_done_count = '0;
  logic [NQ-1:0] q_error;
  logic [NQ-1:0] irq;
  logic quiesce;
  logic idle = 1'b1;
  logic log_valid = 1'b0;
  logic log_ready;
  err_log_t log_entry = '0;
  logic cnt_ecc_corr = 1'b0;
  logic cnt_ecc_uncorr = 1'b0;
  logic cnt_cksum = 1'b0;
  logic cnt_retry = 1'b0;
  logic stray_r_valid = 1'b0;
  logic [AXI_ID_W-1:0] stray_r_id = '0;
  logic stray_b_valid = 1'b0;
  logic [AXI_ID_W-1:0] stray_b_id = '0;
  logic spad_ready = 1'b0;
  logic scrub_en;
  logic [23:0] scrub_interval;
  logic scrub_pass = 1'b0;
  logic cnt_scrub_corr = 1'b0;
  logic cnt_scrub_uncorr = 1'b0;
  logic array_busy = 1'b0;

  abx_csr dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_s_axil_awvalid (awvalid),
      .o_s_axil_awready (awready),
      .i_s_axil_awaddr  (awaddr),
      .i_s_axil_awprot  (3'b000),
      .i_s_axil_wvalid  (wvalid),
      .o_s_axil_wready  (wready),
      .i_s_axil_wdata   (wdata),
      .i_s_axil_wstrb   (wstrb),
      .o_s_axil_bvalid  (bvalid),
      .i_s_axil_bready  (bready),
      .o_s_axil_bresp   (bresp),
      .i_s_axil_arvalid (arvalid),
      .o_s_axil_arready (arready),
      .i_s_axil_araddr  (araddr),
      .i_s_axil_arprot  (3'b000),
      .o_s_axil_rvalid  (rvalid),
      .i_s_axil_rready  (rready),
      .o_s_axil_rdata   (rdata),
      .o_s_axil_rresp   (rresp),
      .o_q_cfg          (q_cfg),
      .o_q_doorbell     (q_doorbell),
      .o_q_reset_req    (q_reset_req),
      .i_q_locked       (q_locked),
      .i_q_force_disable(q_force_disable),
      .i_q_status       (q_status),
      .i_q_last_avail   (q_last_avail),
      .i_q_used_idx     (q_used_idx),
      .i_q_done_valid   (q_done_valid),
      .i_q_done_count   (q_done_count),
      .i_q_error        (q_error),
      .o_irq            (irq),
      .o_quiesce        (quiesce),
      .i_idle           (idle),
      .i_log_valid      (log_valid),
      .o_log_ready      (log_ready),
      .i_log            (log_entry),
      .i_cnt_ecc_corr   (cnt_ecc_corr),
      .i_cnt_ecc_uncorr (cnt_ecc_uncorr),
      .i_cnt_cksum      (cnt_cksum),
      .i_cnt_retry      (cnt_retry),
      .i_stray_r_valid  (stray_r_valid),
      .i_stray_r_id     (stray_r_id),
      .i_stray_b_valid  (stray_b_valid),
      .i_stray_b_id     (stray_b_id),
      .i_spad_ready     (spad_ready),
      .o_scrub_en       (scrub_en),
      .o_scrub_interval (scrub_interval),
      .i_scrub_pass     (scrub_pass),
      .i_cnt_scrub_corr (cnt_scrub_corr),
      .i_cnt_scrub_uncorr(cnt_scrub_uncorr),
      .i_array_busy     (array_busy)
  );

  // Handshakes seen at each rising edge
  logic aw_hs = 1'b0;
  logic w_hs = 1'b0;
  logic b_hs = 1'b0;
  logic ar_hs = 1'b0;
  logic r_hs = 1'b0;
  logic log_hs = 1'b0;
  logic [1:0] b_resp_seen = '0;
  logic [31:0] r_data_seen = '0;
  logic [1:0] r_resp_seen = '0;
  int unsigned doorbells[NQ];
  int unsigned reset_reqs[NQ];

  // Busy cycles seen at the port since the last block reset
  longint unsigned busy_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) busy_seen <= 0;
    else if (array_busy) busy_seen <= busy_seen + 1;
  end

  always @(posedge clk) begin
    aw_hs  <= awvalid && awready;
    w_hs   <= wvalid && wready;
    b_hs   <= bvalid && bready;
    ar_hs  <= arvalid && arready;
    r_hs   <= rvalid && rready;
    log_hs <= log_valid && log_ready;
    if (bvalid && bready) b_resp_seen <= bresp;
    if (rvalid && rready) begin
      r_data_seen <= rdata;
      r_resp_seen <= rresp;
    end
    for (int q = 0; q < NQ; q++) begin
      if (q_doorbell[q]) doorbells[q]++;
      if (q_reset_req[q]) reset_reqs[q]++;
    end
  end

  // Queue lifecycle stand-in for abx_ras
  typedef enum int {
    M_OFF,
    M_RUN,
    M_NEEDS_RESET,
    M_RESETTING
  } model_state_e;

  localparam int unsigned RESET_CYCLES = 40;

  model_state_e m_state[NQ];
  bit m_active[NQ];
  bit m_reset_done[NQ];
  bit [7:0] m_last_error[NQ];
  int m_reset_timer[NQ];
  bit m_enter_nr[NQ];
  longint unsigned m_done_at[NQ];
  logic [NQ-1:0] m_force_r = '0;
  logic [NQ-1:0] m_error_r = '0;
  logic [NQ-1:0] m_clear_r = '0;

  initial begin
    for (int q = 0; q < NQ; q++) begin
      m_state[q] = M_OFF;
      m_active[q] = 0;
      m_reset_done[q] = 0;
      m_last_error[q] = '0;
      m_enter_nr[q] = 0;
      m_done_at[q] = 0;
    end
  end

  // The end of a reset raises reset done together with the clear pulse, and the code
  // and the indices of the ring and completion units read 0 from the cycle after it
  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) begin
      m_force_r[q] <= 1'b0;
      m_error_r[q] <= 1'b0;
      m_clear_r[q] <= 1'b0;
      if (!rst_n) begin
        m_state[q] = M_OFF;
        m_active[q] = 0;
        m_reset_done[q] = 0;
        m_last_error[q] = '0;
        m_enter_nr[q] = 0;
        m_done_at[q] = 0;
      end else begin
        if (q_cfg[q].enable) m_reset_done[q] = 0;
        if (log_valid && log_ready && log_entry.qid == qid_t'(q) &&
            log_entry.code != LOG_STRAY_RESPONSE)
          m_last_error[q] = log_entry.code;
        if (m_clear_r[q]) begin
          m_last_error[q] = '0;
          q_last_avail[q] <= '0;
          q_used_idx[q] <= '0;
        end
        case (m_state[q])
          M_RESETTING: begin
            if (m_reset_timer[q] == 0) begin
              m_state[q] = M_OFF;
              m_reset_done[q] = 1;
              m_done_at[q] = cycle;
              m_force_r[q] <= 1'b1;
              m_clear_r[q] <= 1'b1;
            end else begin
              m_reset_timer[q]--;
            end
          end
          default: begin
            if (m_enter_nr[q]) begin
              m_state[q] = M_NEEDS_RESET;
              m_force_r[q] <= 1'b1;
              m_error_r[q] <= 1'b1;
            end else if (m_state[q] == M_OFF && q_cfg[q].enable) begin
              m_state[q] = M_RUN;
            end else if (m_state[q] == M_RUN && !q_cfg[q].enable && !m_active[q]) begin
              m_state[q] = M_OFF;
            end
          end
        endcase
        m_enter_nr[q] = 0;
        if (q_reset_req[q] && m_state[q] != M_RESETTING) begin
          m_state[q] = M_RESETTING;
          m_reset_timer[q] = RESET_CYCLES;
          m_reset_done[q] = 0;
          m_done_at[q] = 0;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      q_status[q].reset_done = m_reset_done[q];
      q_status[q].last_error = m_last_error[q];
      case (m_state[q])
        M_RESETTING: q_status[q].state = QS_RESETTING;
        M_NEEDS_RESET: q_status[q].state = QS_NEEDS_RESET;
        default:
        q_status[q].state = !m_active[q] ? QS_DISABLED : q_cfg[q].enable ? QS_ACTIVE : QS_DRAINING;
      endcase
      q_locked[q] = m_state[q] != M_OFF || m_active[q];
    end
  end

  assign q_force_disable = m_force_r;
  assign q_error = m_error_r;

  // Results, one PASS or FAIL line per test
  int unsigned checks = 0;
  int unsigned test_errors = 0;
  int unsigned passes = 0;
  int unsigned fails = 0;
  string test_name = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      test_errors++;
      if (test_errors <= 10) $display("  error in %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  function automatic void begin_test(string name);
    test_name = name;
    test_errors = 0;
    checks = 0;
    $display("Running %s", name);
  endfunction

  function automatic void end_test();
    if (test_errors == 0 && checks > 0) begin
      passes++;
      $display("PASS %s (%0d checks)", test_name, checks);
    end else begin
      fails++;
      $display("FAIL %s (%0d of %0d checks failed)", test_name, test_errors, checks);
    end
  endfunction

  // Drive at the falling edge, look at handshakes after it
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strb = 4'hF, input int aw_gap = -1,
                            input int w_gap = -1, input int b_gap = -1);
    int waited = 0;
    if (aw_gap < 0) aw_gap = $urandom_range(0, 3);
    if (w_gap < 0) w_gap = $urandom_range(0, 3);
    if (b_gap < 0) b_gap = $urandom_range(0, 2);
    fork
      begin
        step(aw_gap);
        awvalid = 1'b1;
        awaddr  = addr;
        do step(); while (!aw_hs && ++waited < 200);
        awvalid = 1'b0;
      end
      begin
        step(w_gap);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do step(); while (!w_hs && ++waited < 200);
        wvalid = 1'b0;
      end
    join
    step(b_gap);
    bready = 1'b1;
    waited = 0;
    do step(); while (!b_hs && ++waited < 200);
    bready = 1'b0;
    check(waited < 200, $sformatf("write %h answered", addr));
    resp = b_resp_seen;
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, input int ar_gap = -1,
                           input int r_gap = -1);
    int waited = 0;
    if (ar_gap < 0) ar_gap = $urandom_range(0, 3);
    if (r_gap < 0) r_gap = $urandom_range(0, 2);
    step(ar_gap);
    arvalid = 1'b1;
    araddr  = addr;
    do step(); while (!ar_hs && ++waited < 200);
    arvalid = 1'b0;
    step(r_gap);
    rready = 1'b1;
    waited = 0;
    do step(); while (!r_hs && ++waited < 200);
    rready = 1'b0;
    check(waited < 200 && r_resp_seen == OKAY, $sformatf("read %h answered OKAY", addr));
    data = r_data_seen;
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == OKAY, $sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic expect_read(bit [15:0] addr, bit [31:0] want, string name, bit [31:0] mask = '1);
    bit [31:0] value;
    axil_read(addr, value);
    check((value & mask) == (want & mask), $sformatf(
          "%s (%h) reads %h, expected %h", name, addr, value & mask, want & mask));
  endtask

  task automatic block_reset(int cycles = 6);
    step();
    rst_n = 1'b0;
    spad_ready = 1'b0;
    step(cycles);
    rst_n = 1'b1;
    step();
  endtask

  // Set a queue up with legal rings and enable it
  task automatic setup_queue(int q, bit [15:0] size = 16'd64);
    wr(qpage(q, Q_DESC_LO), 32'h1000_0000 + 32'(q) * 32'h10000);
    wr(qpage(q, Q_DESC_HI), 32'h0000_0001);
    wr(qpage(q, Q_AVAIL_LO), 32'h2000_0002 + 32'(q) * 32'h10000);
    wr(qpage(q, Q_AVAIL_HI), 32'h0);
    wr(qpage(q, Q_USED_LO), 32'h3000_0004 + 32'(q) * 32'h10000);
    wr(qpage(q, Q_USED_HI), 32'h0);
    wr(qpage(q, Q_SIZE), {16'd0, size});
    wr(qpage(q, Q_CTRL), 32'h1);
  endtask

  task automatic wait_cycles_until(ref logic signal, input int limit, output int waited);
    waited = 0;
    while (!signal && waited < limit) begin
      step();
      waited++;
    end
  endtask

  `include "csr_tests.svh"

  initial begin
    rst_n = 1'b0;
    step(8);
    test_reset_values();
    test_access_types();
    test_partial_strobe();
    test_counters();
    test_same_cycle();
    test_enable_check();
    test_locking();
    test_doorbells();
    test_queue_reset();
    test_needs_reset();
    test_coalesce_count();
    test_coalesce_timer();
    test_irq_error();
    test_error_log();
    test_first_cycle();
    test_reset_mid_transfer();
    test_random_traffic();
    test_stray();
    test_spad_ready();
    test_scrub_interval();
    test_ack_race();
    test_doorbell_reset();
    test_array_busy();
    test_reset_end();
    $display("tb_csr: %0d tests passed, %0d failed", passes, fails);
    $display("DONE tb_csr");
    $finish;
  end

  // Stop a hung run
  initial begin
    #(50_000_000);
    $display("FAIL tb_csr: time-out");
    $display("DONE tb_csr");
    $finish;
  end

endmodule
