// Register file

module abx_csr
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_s_axil_awvalid,
  output logic                            o_s_axil_awready,
  input  logic [CSR_ADDR_W-1:0]           i_s_axil_awaddr,
  input  logic [2:0]                      i_s_axil_awprot,
  input  logic                            i_s_axil_wvalid,
  output logic                            o_s_axil_wready,
  input  logic [31:0]                     i_s_axil_wdata,
  input  logic [3:0]                      i_s_axil_wstrb,
  output logic                            o_s_axil_bvalid,
  input  logic                            i_s_axil_bready,
  output logic [1:0]                      o_s_axil_bresp,
  input  logic                            i_s_axil_arvalid,
  output logic                            o_s_axil_arready,
  input  logic [CSR_ADDR_W-1:0]           i_s_axil_araddr,
  input  logic [2:0]                      i_s_axil_arprot,
  output logic                            o_s_axil_rvalid,
  input  logic                            i_s_axil_rready,
  output logic [31:0]                     o_s_axil_rdata,
  output logic [1:0]                      o_s_axil_rresp,
  output q_cfg_t    [NUM_QUEUES-1:0]      o_q_cfg,
  output logic      [NUM_QUEUES-1:0]      o_q_doorbell,
  output logic      [NUM_QUEUES-1:0]      o_q_reset_req,
  input  logic      [NUM_QUEUES-1:0]      i_q_locked,
  input  logic      [NUM_QUEUES-1:0]      i_q_force_disable,
  input  q_status_t [NUM_QUEUES-1:0]      i_q_status,
  input  logic      [NUM_QUEUES-1:0][15:0] i_q_last_avail,
  input  logic      [NUM_QUEUES-1:0][15:0] i_q_used_idx,
  input  logic      [NUM_QUEUES-1:0]      i_q_done_valid,
  input  logic      [NUM_QUEUES-1:0][2:0] i_q_done_count,
  input  logic      [NUM_QUEUES-1:0]      i_q_error,
  output logic      [NUM_QUEUES-1:0]      o_irq,
  output logic                            o_quiesce,
  input  logic                            i_idle,
  input  logic                            i_log_valid,
  output logic                            o_log_ready,
  input  err_log_t                        i_log,
  input  logic                            i_cnt_ecc_corr,
  input  logic                            i_cnt_ecc_uncorr,
  input  logic                            i_cnt_cksum,
  input  logic                            i_cnt_retry,
  input  logic                            i_cnt_stray,
  output logic                            o_scrub_en,
  output logic [15:0]                     o_scrub_interval,
  input  logic                            i_scrub_pass
);

  assign o_s_axil_awready = '0;
  assign o_s_axil_wready = '0;
  assign o_s_axil_bvalid = '0;
  assign o_s_axil_bresp = '0;
  assign o_s_axil_arready = '0;
  assign o_s_axil_rvalid = '0;
  assign o_s_axil_rdata = '0;
  assign o_s_axil_rresp = '0;
  assign o_q_cfg = '0;
  assign o_q_doorbell = '0;
  assign o_q_reset_req = '0;
  assign o_irq = '0;
  assign o_quiesce = '0;
  assign o_log_ready = '0;
  assign o_scrub_en = '0;
  assign o_scrub_interval = '0;

endmodule
