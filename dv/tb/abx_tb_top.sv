// Top-level testbench

module abx_tb_top;
  import abx_tb_pkg::*;
  import abx_tb_cfg_pkg::*;
  import abx_tb_regs_pkg::*;

  localparam int unsigned USER_W = QUEUE_W;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  always #1 clk = ~clk;

  // Memory side selects the DUT or the self-test manager
  bit use_manager = 1'b0;

  // DUT manager port
  logic dut_awvalid, dut_awready;
  logic [ID_W-1:0] dut_awid;
  logic [ADDR_W-1:0] dut_awaddr;
  logic [7:0] dut_awlen;
  logic [2:0] dut_awsize;
  logic [1:0] dut_awburst;
  logic [3:0] dut_awcache;
  logic [2:0] dut_awprot;
  logic [USER_W-1:0] dut_awuser;
  logic dut_wvalid, dut_wready;
  logic [DATA_W-1:0] dut_wdata;
  logic [STRB_W-1:0] dut_wstrb;
  logic dut_wlast;
  logic dut_bvalid, dut_bready;
  logic dut_arvalid, dut_arready;
  logic [ID_W-1:0] dut_arid;
  logic [ADDR_W-1:0] dut_araddr;
  logic [7:0] dut_arlen;
  logic [2:0] dut_arsize;
  logic [1:0] dut_arburst;
  logic [3:0] dut_arcache;
  logic [2:0] dut_arprot;
  logic [USER_W-1:0] dut_aruser;
  logic dut_rvalid, dut_rready;

  // Self-test manager port
  logic mgr_awvalid;
  logic [ID_W-1:0] mgr_awid;
  logic [ADDR_W-1:0] mgr_awaddr;
  logic [7:0] mgr_awlen;
  logic [2:0] mgr_awsize;
  logic [1:0] mgr_awburst;
  logic [3:0] mgr_awcache;
  logic [2:0] mgr_awprot;
  logic [USER_W-1:0] mgr_awuser;
  logic mgr_wvalid;
  logic [DATA_W-1:0] mgr_wdata;
  logic [STRB_W-1:0] mgr_wstrb;
  logic mgr_wlast;
  logic mgr_bready;
  logic mgr_arvalid;
  logic [ID_W-1:0] mgr_arid;
  logic [ADDR_W-1:0] mgr_araddr;
  logic [7:0] mgr_arlen;
  logic [2:0] mgr_arsize;
  logic [1:0] mgr_arburst;
  logic [3:0] mgr_arcache;
  logic [2:0] mgr_arprot;
  logic [USER_W-1:0] mgr_aruser;
  logic mgr_rready;

  // Memory port
  logic mem_awvalid, mem_awready;
  logic [ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic [3:0] mem_awcache;
  logic [2:0] mem_awprot;
  logic [USER_W-1:0] mem_awuser;
  logic mem_wvalid, mem_wready;
  logic [DATA_W-1:0] mem_wdata;
  logic [STRB_W-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid, mem_bready;
  logic [ID_W-1:0] mem_bid;
  logic [1:0] mem_bresp;
  logic mem_arvalid, mem_arready;
  logic [ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic [3:0] mem_arcache;
  logic [2:0] mem_arprot;
  logic [USER_W-1:0] mem_aruser;
  logic mem_rvalid, mem_rready;
  logic [ID_W-1:0] mem_rid;
  logic [DATA_W-1:0] mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;

  logic [NUM_QUEUES-1:0] irq;

  abx_axil_if axil_bus (.clk(clk));
  abx_tb_irq_if irq_bus (.clk(clk));
  assign irq_bus.irq   = 16'(irq);
  assign irq_bus.rst_n = rst_n;

  // Select the memory requester
  always_comb begin
    mem_awvalid = use_manager ? mgr_awvalid : dut_awvalid;
    mem_awid = use_manager ? mgr_awid : dut_awid;
    mem_awaddr = use_manager ? mgr_awaddr : dut_awaddr;
    mem_awlen = use_manager ? mgr_awlen : dut_awlen;
    mem_awsize = use_manager ? mgr_awsize : dut_awsize;
    mem_awburst = use_manager ? mgr_awburst : dut_awburst;
    mem_awcache = use_manager ? mgr_awcache : dut_awcache;
    mem_awprot = use_manager ? mgr_awprot : dut_awprot;
    mem_awuser = use_manager ? mgr_awuser : dut_awuser;
    mem_wvalid = use_manager ? mgr_wvalid : dut_wvalid;
    mem_wdata = use_manager ? mgr_wdata : dut_wdata;
    mem_wstrb = use_manager ? mgr_wstrb : dut_wstrb;
    mem_wlast = use_manager ? mgr_wlast : dut_wlast;
    mem_bready = use_manager ? mgr_bready : dut_bready;
    mem_arvalid = use_manager ? mgr_arvalid : dut_arvalid;
    mem_arid = use_manager ? mgr_arid : dut_arid;
    mem_araddr = use_manager ? mgr_araddr : dut_araddr;
    mem_arlen = use_manager ? mgr_arlen : dut_arlen;
    mem_arsize = use_manager ? mgr_arsize : dut_arsize;
    mem_arburst = use_manager ? mgr_arburst : dut_arburst;
    mem_arcache = use_manager ? mgr_arcache : dut_arcache;
    mem_arprot = use_manager ? mgr_arprot : dut_arprot;
    mem_aruser = use_manager ? mgr_aruser : dut_aruser;
    mem_rready = use_manager ? mgr_rready : dut_rready;
    dut_awready = !use_manager && mem_awready;
    dut_wready = !use_manager && mem_wready;
    dut_bvalid = !use_manager && mem_bvalid;
    dut_arready = !use_manager && mem_arready;
    dut_rvalid = !use_manager && mem_rvalid;
  end

  abx_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_axil_awvalid(axil_bus.awvalid),
      .o_s_axil_awready(axil_bus.awready),
      .i_s_axil_awaddr(axil_bus.awaddr),
      .i_s_axil_awprot(axil_bus.awprot),
      .i_s_axil_wvalid(axil_bus.wvalid),
      .o_s_axil_wready(axil_bus.wready),
      .i_s_axil_wdata(axil_bus.wdata),
      .i_s_axil_wstrb(axil_bus.wstrb),
      .o_s_axil_bvalid(axil_bus.bvalid),
      .i_s_axil_bready(axil_bus.bready),
      .o_s_axil_bresp(axil_bus.bresp),
      .i_s_axil_arvalid(axil_bus.arvalid),
      .o_s_axil_arready(axil_bus.arready),
      .i_s_axil_araddr(axil_bus.araddr),
      .i_s_axil_arprot(axil_bus.arprot),
      .o_s_axil_rvalid(axil_bus.rvalid),
      .i_s_axil_rready(axil_bus.rready),
      .o_s_axil_rdata(axil_bus.rdata),
      .o_s_axil_rresp(axil_bus.rresp),
      .o_m_axi_awvalid(dut_awvalid),
      .i_m_axi_awready(dut_awready),
      .o_m_axi_awid(dut_awid),
      .o_m_axi_awaddr(dut_awaddr),
      .o_m_axi_awlen(dut_awlen),
      .o_m_axi_awsize(dut_awsize),
      .o_m_axi_awburst(dut_awburst),
      .o_m_axi_awcache(dut_awcache),
      .o_m_axi_awprot(dut_awprot),
      .o_m_axi_awuser(dut_awuser),
      .o_m_axi_wvalid(dut_wvalid),
      .i_m_axi_wready(dut_wready),
      .o_m_axi_wdata(dut_wdata),
      .o_m_axi_wstrb(dut_wstrb),
      .o_m_axi_wlast(dut_wlast),
      .i_m_axi_bvalid(dut_bvalid),
      .o_m_axi_bready(dut_bready),
      .i_m_axi_bid(mem_bid),
      .i_m_axi_bresp(mem_bresp),
      .o_m_axi_arvalid(dut_arvalid),
      .i_m_axi_arready(dut_arready),
      .o_m_axi_arid(dut_arid),
      .o_m_axi_araddr(dut_araddr),
      .o_m_axi_arlen(dut_arlen),
      .o_m_axi_arsize(dut_arsize),
      .o_m_axi_arburst(dut_arburst),
      .o_m_axi_arcache(dut_arcache),
      .o_m_axi_arprot(dut_arprot),
      .o_m_axi_aruser(dut_aruser),
      .i_m_axi_rvalid(dut_rvalid),
      .o_m_axi_rready(dut_rready),
      .i_m_axi_rid(mem_rid),
      .i_m_axi_rdata(mem_rdata),
      .i_m_axi_rresp(mem_rresp),
      .i_m_axi_rlast(mem_rlast),
      .o_irq(irq)
  );

  abx_axi_mem #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .USER_W(USER_W)
  ) u_mem (
      .i_clk(clk),
      .i_rst_n(mem_rst_n),
      .i_awvalid(mem_awvalid),
      .o_awready(mem_awready),
      .i_awid(mem_awid),
      .i_awaddr(mem_awaddr),
      .i_awlen(mem_awlen),
      .i_awsize(mem_awsize),
      .i_awburst(mem_awburst),
      .i_awcache(mem_awcache),
      .i_awprot(mem_awprot),
      .i_awuser(mem_awuser),
      .i_wvalid(mem_wvalid),
      .o_wready(mem_wready),
      .i_wdata(mem_wdata),
      .i_wstrb(mem_wstrb),
      .i_wlast(mem_wlast),
      .o_bvalid(mem_bvalid),
      .i_bready(mem_bready),
      .o_bid(mem_bid),
      .o_bresp(mem_bresp),
      .i_arvalid(mem_arvalid),
      .o_arready(mem_arready),
      .i_arid(mem_arid),
      .i_araddr(mem_araddr),
      .i_arlen(mem_arlen),
      .i_arsize(mem_arsize),
      .i_arburst(mem_arburst),
      .i_arcache(mem_arcache),
      .i_arprot(mem_arprot),
      .i_aruser(mem_aruser),
      .o_rvalid(mem_rvalid),
      .i_rready(mem_rready),
      .o_rid(mem_rid),
      .o_rdata(mem_rdata),
      .o_rresp(mem_rresp),
      .o_rlast(mem_rlast)
  );

  abx_tb_axi_mgr #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .USER_W(USER_W)
  ) u_mgr (
      .i_clk(clk),
      .i_rst_n(mem_rst_n),
      .o_awvalid(mgr_awvalid),
      .i_awready(mem_awready && use_manager),
      .o_awid(mgr_awid),
      .o_awaddr(mgr_awaddr),
      .o_awlen(mgr_awlen),
      .o_awsize(mgr_awsize),
      .o_awburst(mgr_awburst),
      .o_awcache(mgr_awcache),
      .o_awprot(mgr_awprot),
      .o_awuser(mgr_awuser),
      .o_wvalid(mgr_wvalid),
      .i_wready(mem_wready && use_manager),
      .o_wdata(mgr_wdata),
      .o_wstrb(mgr_wstrb),
      .o_wlast(mgr_wlast),
      .i_bvalid(mem_bvalid && use_manager),
      .o_bready(mgr_bready),
      .i_bid(mem_bid),
      .i_bresp(mem_bresp),
      .o_arvalid(mgr_arvalid),
      .i_arready(mem_arready && use_manager),
      .o_arid(mgr_arid),
      .o_araddr(mgr_araddr),
      .o_arlen(mgr_arlen),
      .o_arsize(mgr_arsize),
      .o_arburst(mgr_arburst),
      .o_arcache(mgr_arcache),
      .o_arprot(mgr_arprot),
      .o_aruser(mgr_aruser),
      .i_rvalid(mem_rvalid && use_manager),
      .o_rready(mgr_rready),
      .i_rid(mem_rid),
      .i_rdata(mem_rdata),
      .i_rresp(mem_rresp),
      .i_rlast(mem_rlast)
  );

  // Test environment
  string test_name = "";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 2_000_000;
  longint unsigned progress_every = 100_000;
  bit expect_protocol_errors = 1'b0;
  bit allow_simulator_errors = 1'b0;
  abx_axil_drv axil;
  abx_model_hook model;
  abx_scoreboard scoreboard;
  abx_ring_mon monitor;
  abx_ring_drv rings[NUM_QUEUES];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle != 0 && cycle % progress_every == 0)
      $display("[%0t] progress: %s cycle %0d, %s", $time, test_name, cycle, u_mem.stats.summary());
    if (cycle >= watchdog_limit) finish_test($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // Assert both resets for some cycles
  task automatic reset_all(int unsigned cycles = 10);
    rst_n <= 1'b0;
    mem_rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Build the driver, scoreboard and monitor for ring tests
  function automatic void build_env();
    model = abx_tb_model_factory::create(BUILD_ID, u_mem.cfg);
    scoreboard = new(model, u_mem.store, u_mem.stats);
    monitor = new(u_mem.log, u_mem.stats);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      rings[q] = new(q, u_mem.store, axil, u_mem.stats, irq_bus);
      rings[q].monitor = monitor;
      rings[q].scoreboard = scoreboard;
    end
  endfunction

  // Configure the memory for DUT traffic
  function automatic void dut_memory();
    u_mem.cfg.num_queues = NUM_QUEUES;
    u_mem.cfg.check_attributes = 1;
    u_mem.cfg.check_id_map = 1;
  endfunction

  // Errors the simulator has counted, failed RTL assertions among them. Upset tests raise
  // the error limit and go on past a failure, so the verdict reads the count.
  function automatic int unsigned simulator_errors();
`ifdef VERILATOR
    return $c32("Verilated::threadContextp()->errorCount()");
`else
    return 0;
`endif
  endfunction

  // Print the verdict and stop
  function automatic void finish_test(string reason = "");
    int unsigned sim_errors = simulator_errors();
`ifndef VERILATOR
    if (reason == "") reason = "the simulator error count cannot be read";
`endif
    if (reason == "" && u_mem.stats.protocol_errors != 0 && !expect_protocol_errors)
      reason = $sformatf(
          "%0d AXI protocol errors, first %s",
          u_mem.stats.protocol_errors,
          u_mem.stats.protocol_messages[0]
      );
    if (reason == "" && abx_tb_report::errors != 0)
      reason = $sformatf(
          "%0d errors, first: %s", abx_tb_report::errors, abx_tb_report::first_error
      );
    if (sim_errors != 0 && allow_simulator_errors)
      $display("[%0t] simulator: %0d errors, allowed in this test", $time, sim_errors);
    else if (sim_errors != 0) $display("[%0t] simulator: %0d errors", $time, sim_errors);
    if (reason == "" && sim_errors != 0 && !allow_simulator_errors)
      reason = $sformatf("%0d simulator errors (failed assertions, see %%Error above)", sim_errors);
    $display("[%0t] memory: %s", $time, u_mem.stats.summary());
    if (monitor != null) $display("[%0t] %s", $time, monitor.summary());
    if (reason == "") $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %s", test_name, reason);
    $finish;
  endfunction

  // No port offers or accepts a transfer while the block is in reset
  dut_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(axil_bus.awready || axil_bus.wready ||
    axil_bus.bvalid || axil_bus.arready || axil_bus.rvalid || dut_awvalid || dut_wvalid ||
    dut_arvalid || dut_rready || dut_bready || (|irq)))
  else abx_tb_report::error("block offers or accepts a transfer during reset");

  `include "abx_tb_tests_mem.svh"
  `include "abx_tb_tests_csr.svh"
  `include "abx_tb_tests_job.svh"
  `include "abx_tb_tests_checks.svh"
  `include "abx_tb_tests_util.svh"
  `include "abx_tb_tests_gemm.svh"
  `include "abx_tb_tests_ring.svh"
  `include "abx_tb_tests_reset.svh"
  `include "abx_tb_tests_fmt.svh"
  `include "abx_tb_tests_perf.svh"
  `include "abx_tb_tests_fault.svh"
  `include "abx_tb_tests_ras.svh"
  `include "abx_tb_tests_ecc.svh"
  `include "abx_tb_tests_corner.svh"
  `include "abx_tb_tests_limits.svh"
  `include "abx_tb_tests_mx.svh"
  `include "abx_tb_tests_reset_race.svh"
  `include "abx_tb_tests_budget.svh"

  // Run each test in its own process. A test then compiles as its own C++
  // function instead of one large coroutine that a single compiler process takes
  // most of the build to optimize.
  bit test_claimed = 1'b0;
  bit test_go = 1'b0;

`define ABX_TB_TEST(NAME) \
  initial begin \
    string wanted; \
    if ($value$plusargs("TEST=%s", wanted) && wanted == `"NAME`") begin \
      test_claimed = 1'b1; \
      wait (test_go); \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `ABX_TB_TEST(mem_rw_basic)
  `ABX_TB_TEST(mem_reorder)
  `ABX_TB_TEST(mem_interleave)
  `ABX_TB_TEST(mem_backpressure)
  `ABX_TB_TEST(mem_fixed_latency)
  `ABX_TB_TEST(mem_errors)
  `ABX_TB_TEST(mem_protocol)
  `ABX_TB_TEST(mem_reset)
  `ABX_TB_TEST(csr_id_read)
  `ABX_TB_TEST(csr_reset_values)
  `ABX_TB_TEST(top_int8_smoke)
  `ABX_TB_TEST(top_ring_basic)
  `ABX_TB_TEST(top_used_idx_wrap)
  `ABX_TB_TEST(tb_ring_checks)
  `ABX_TB_TEST(top_int8_random)
  `ABX_TB_TEST(top_int8_k1)
  `ABX_TB_TEST(top_int8_pass_32_cycles)
  `ABX_TB_TEST(top_int8_edge_padding)
  `ABX_TB_TEST(top_int8_transpose)
  `ABX_TB_TEST(top_int8_outputs)
  `ABX_TB_TEST(top_d_multi_descriptor)
  `ABX_TB_TEST(top_int8_multi_super)
  `ABX_TB_TEST(top_ordered_dependency)
  `ABX_TB_TEST(top_ring_multi_queue)
  `ABX_TB_TEST(top_ring_indirect_next)
  `ABX_TB_TEST(top_ring_malformed)
  `ABX_TB_TEST(top_ring_chain_loop)
  `ABX_TB_TEST(top_ring_no_notify_race)
  `ABX_TB_TEST(top_disable_mid_job)
  `ABX_TB_TEST(top_enable_acts_as_doorbell)
  `ABX_TB_TEST(top_ring_idx_wrap)
  `ABX_TB_TEST(top_error_log)
  `ABX_TB_TEST(top_operand_read_error)
  `ABX_TB_TEST(top_dwrite_error)
  `ABX_TB_TEST(top_needs_reset_isolation)
  `ABX_TB_TEST(top_queue_reset_mid_job)
  `ABX_TB_TEST(top_queue_reset_tile_store)
  `ABX_TB_TEST(top_doorbell_during_reset)
  `ABX_TB_TEST(top_reset_mid_traffic)
  `ABX_TB_TEST(top_reset_after_quiesce)
  `ABX_TB_TEST(top_reset_block_alone)
  `ABX_TB_TEST(top_access_first_cycle_after_reset)
  `ABX_TB_TEST(top_budget_expiry)
  `ABX_TB_TEST(top_budget_stalled_load)
  `ABX_TB_TEST(top_queue_reset_stale_read)
  `ABX_TB_TEST(top_fp_drain_spacing)
  `ABX_TB_TEST(top_four_bit_padding)
  `ABX_TB_TEST(top_fp_nan_propagation)
  `ABX_TB_TEST(top_perf_gemm_nn)
  `ABX_TB_TEST(top_perf_gemm_nt)
  `ABX_TB_TEST(top_perf_gemm_tn)
  `ABX_TB_TEST(top_perf_gemm_tt)
  `ABX_TB_TEST(top_perf_queue_gap)
  `ABX_TB_TEST(top_rate_int8)
  `ABX_TB_TEST(top_rate_int4)
  `ABX_TB_TEST(top_rate_e4m3)
  `ABX_TB_TEST(top_rate_mxfp4)
  `ABX_TB_TEST(top_fmt_random)
  `ABX_TB_TEST(top_fmt_mix)
  `ABX_TB_TEST(top_fp_e4m3_saturation)
  `ABX_TB_TEST(top_fmt_reject)
  `ABX_TB_TEST(top_mxfp4_super_tile)
  `ABX_TB_TEST(top_mxfp4_k_sweep)
  `ABX_TB_TEST(top_mxfp4_nan)
  `ABX_TB_TEST(top_fp_back_to_back)
  `ABX_TB_TEST(top_int4_mxfp4_alternate)
  `ABX_TB_TEST(top_int_short_after_long)
  `ABX_TB_TEST(top_mxfp4_tag_upset)
  `ABX_TB_TEST(top_upset_retry)
  `ABX_TB_TEST(top_upset_twice)
  `ABX_TB_TEST(fault_campaign)
  `ABX_TB_TEST(fault_registers)
  `ABX_TB_TEST(top_stash_upset_retry)
  `ABX_TB_TEST(top_stash_upset_twice)
  `ABX_TB_TEST(top_preload_upset_retry)
  `ABX_TB_TEST(top_queue_reset_late_reads)
  `ABX_TB_TEST(top_job_error_kinds)
  `ABX_TB_TEST(top_budget_shared)
  `ABX_TB_TEST(top_dead_reads_isolation)
  `ABX_TB_TEST(top_context_reuse_isolation)
  `ABX_TB_TEST(top_ras_random_stress)
  `ABX_TB_TEST(top_fault_isolation_figures)
  `ABX_TB_TEST(top_irq_coalescing)
  `ABX_TB_TEST(top_error_log_multi_queue)
  `ABX_TB_TEST(top_register_races)
  `ABX_TB_TEST(top_queue_reset_first_access)
  `ABX_TB_TEST(top_scrub_idle_line)
  `ABX_TB_TEST(top_spad_single_bit)
  `ABX_TB_TEST(top_spad_double_bit)
  `ABX_TB_TEST(top_spad_retry_poison)
  `ABX_TB_TEST(top_irq_on_queue_error)
  `ABX_TB_TEST(top_d_spare_descriptors)
  `ABX_TB_TEST(top_scale_inf_zero_column)
  `ABX_TB_TEST(top_used_batch_wrap)
  `ABX_TB_TEST(top_axil_back_to_back)
  `ABX_TB_TEST(top_reset_used_ring_dead)
  `ABX_TB_TEST(top_log_stray_flood)
  `ABX_TB_TEST(top_irq_ack_race)
  `ABX_TB_TEST(top_port_limits)
  `ABX_TB_TEST(top_port_read_limit)
  `ABX_TB_TEST(top_port_write_limit)
  `ABX_TB_TEST(top_tile_parity_writeback)
  `ABX_TB_TEST(top_hazard_upset_retry)
  `ABX_TB_TEST(top_row_upset_waiting)
  `ABX_TB_TEST(top_queue_reset_ring_fault_race)
  `ABX_TB_TEST(top_reset_done_status_clear)
  `ABX_TB_TEST(top_budget_before_spad_ready)
  `ABX_TB_TEST(top_budget_ar_backpressure)

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($urandom(seed));
    $display("[%0t] test %s seed %0d build %s", $time, test_name, seed, BUILD_NAME);
    axil = new(axil_bus);
    axil.idle();
    u_mem.cfg.num_queues = NUM_QUEUES;
    if (test_name == "") finish_test("no +TEST given");
    else if (test_name.substr(0, 3) == "mem_" || test_name.substr(0, 2) == "tb_") use_manager = 1;
    reset_all();
    wait_cycles(2);
    if (!test_claimed) finish_test($sformatf("unknown test %s", test_name));
    test_go = 1'b1;
  end

endmodule
