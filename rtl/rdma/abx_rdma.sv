// Read engine

module abx_rdma
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  output logic                          o_m_axi_arvalid,
  input  logic                          i_m_axi_arready,
  output logic [AXI_ID_W-1:0]           o_m_axi_arid,
  output logic [AXI_ADDR_W-1:0]         o_m_axi_araddr,
  output logic [7:0]                    o_m_axi_arlen,
  output logic [2:0]                    o_m_axi_arsize,
  output logic [1:0]                    o_m_axi_arburst,
  output logic [3:0]                    o_m_axi_arcache,
  output logic [2:0]                    o_m_axi_arprot,
  output logic [QUEUE_W-1:0]            o_m_axi_aruser,
  input  logic                          i_m_axi_rvalid,
  output logic                          o_m_axi_rready,
  input  logic [AXI_ID_W-1:0]           i_m_axi_rid,
  input  logic [AXI_DATA_W-1:0]         i_m_axi_rdata,
  input  logic [1:0]                    i_m_axi_rresp,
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
  output logic [LD_TAG_W-1:0]           o_ld_done_tag,
  output logic                          o_sp_valid,
  input  logic                          i_sp_ready,
  output sp_req_t                       o_sp_req,
  input  logic [NUM_CTX-1:0]            i_ctx_abort,
  input  logic [NUM_QUEUES-1:0]         i_q_kill,
  output logic                          o_err_valid,
  output job_err_t                      o_err,
  output logic [NUM_QUEUES-1:0]         o_q_busy,
  output logic [NUM_CTX-1:0]            o_ctx_idle,
  output logic                          o_stray
);

  assign o_m_axi_arvalid = '0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = '0;
  assign o_m_axi_arburst = '0;
  assign o_m_axi_arcache = '0;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_aruser = '0;
  assign o_m_axi_rready = '0;
  assign o_ring_ready = '0;
  assign o_ring_rsp_valid = '0;
  assign o_ring_rsp = '0;
  assign o_ld_ready = '0;
  assign o_ld_done_valid = '0;
  assign o_ld_done_tag = '0;
  assign o_sp_valid = '0;
  assign o_sp_req = '0;
  assign o_err_valid = '0;
  assign o_err = '0;
  assign o_q_busy = '0;
  assign o_ctx_idle = '1;
  assign o_stray = '0;

endmodule
