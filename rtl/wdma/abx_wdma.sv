// Write engine

module abx_wdma
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  output logic                          o_m_axi_awvalid,
  input  logic                          i_m_axi_awready,
  output logic [AXI_ID_W-1:0]           o_m_axi_awid,
  output logic [AXI_ADDR_W-1:0]         o_m_axi_awaddr,
  output logic [7:0]                    o_m_axi_awlen,
  output logic [2:0]                    o_m_axi_awsize,
  output logic [1:0]                    o_m_axi_awburst,
  output logic [3:0]                    o_m_axi_awcache,
  output logic [2:0]                    o_m_axi_awprot,
  output logic [QUEUE_W-1:0]            o_m_axi_awuser,
  output logic                          o_m_axi_wvalid,
  input  logic                          i_m_axi_wready,
  output logic [AXI_DATA_W-1:0]         o_m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]       o_m_axi_wstrb,
  output logic                          o_m_axi_wlast,
  input  logic                          i_m_axi_bvalid,
  output logic                          o_m_axi_bready,
  input  logic [AXI_ID_W-1:0]           i_m_axi_bid,
  input  logic [1:0]                    i_m_axi_bresp,
  input  logic                          i_rb_valid,
  output logic                          o_rb_ready,
  input  rb_t                           i_rb,
  output logic                          o_slot_free_valid,
  output logic                          o_slot_free,
  output logic                          o_sp_valid,
  input  logic                          i_sp_ready,
  output sp_req_t                       o_sp_req,
  input  logic                          i_sp_rsp_valid,
  input  sp_rsp_t                       i_sp_rsp,
  input  logic                          i_cw_valid,
  output logic                          o_cw_ready,
  input  cw_req_t                       i_cw,
  output logic                          o_cwr_valid,
  output cw_rsp_t                       o_cwr,
  input  job_t [NUM_CTX-1:0]            i_job,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  output logic                          o_stored_valid,
  output ctx_t                          o_stored_ctx,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic [NUM_QUEUES-1:0]         o_q_busy,
  output logic                          o_err_valid,
  output job_err_t                      o_err,
  output logic                          o_stray
);

  assign o_m_axi_awvalid = '0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = '0;
  assign o_m_axi_awburst = '0;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awuser = '0;
  assign o_m_axi_wvalid = '0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = '0;
  assign o_m_axi_bready = '0;
  assign o_rb_ready = '0;
  assign o_slot_free_valid = '0;
  assign o_slot_free = '0;
  assign o_sp_valid = '0;
  assign o_sp_req = '0;
  assign o_cw_ready = '0;
  assign o_cwr_valid = '0;
  assign o_cwr = '0;
  assign o_stored_valid = '0;
  assign o_stored_ctx = '0;
  assign o_ctx_idle = '1;
  assign o_q_busy = '0;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_stray = '0;

endmodule
