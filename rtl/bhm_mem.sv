module bhm_mem
  import bhm_pkg::*;
#(
  parameter int SLICE = 0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // line reads
  input  logic                       i_rd_valid,
  output logic                       o_rd_ready,
  input  mrd_req_t                   i_rd,
  output logic                       o_rd_rsp_valid,
  output mrd_rsp_t                   o_rd_rsp,

  // line writes
  input  logic                       i_wr_valid,
  output logic                       o_wr_ready,
  input  mwr_req_t                   i_wr,
  output logic                       o_wr_hs_valid,
  output mwr_hs_t                    o_wr_hs,
  output logic                       o_wr_rsp_valid,
  output mwr_rsp_t                   o_wr_rsp,

  // axi master
  output logic                       o_m_awvalid,
  input  logic                       i_m_awready,
  output logic [MEM_ID_W-1:0]        o_m_awid,
  output logic [ADDR_W-1:0]          o_m_awaddr,
  output logic [AXI_LEN_W-1:0]       o_m_awlen,
  output logic [AXI_SIZE_W-1:0]      o_m_awsize,
  output logic [1:0]                 o_m_awburst,
  output logic                       o_m_wvalid,
  input  logic                       i_m_wready,
  output logic [DATA_W-1:0]          o_m_wdata,
  output logic [STRB_W-1:0]          o_m_wstrb,
  output logic                       o_m_wlast,
  output logic [STRB_W-1:0]          o_m_wuser,
  input  logic                       i_m_bvalid,
  output logic                       o_m_bready,
  input  logic [MEM_ID_W-1:0]        i_m_bid,
  input  logic [1:0]                 i_m_bresp,
  output logic                       o_m_arvalid,
  input  logic                       i_m_arready,
  output logic [MEM_ID_W-1:0]        o_m_arid,
  output logic [ADDR_W-1:0]          o_m_araddr,
  output logic [AXI_LEN_W-1:0]       o_m_arlen,
  output logic [AXI_SIZE_W-1:0]      o_m_arsize,
  output logic [1:0]                 o_m_arburst,
  input  logic                       i_m_rvalid,
  output logic                       o_m_rready,
  input  logic [MEM_ID_W-1:0]        i_m_rid,
  input  logic [DATA_W-1:0]          i_m_rdata,
  input  logic [1:0]                 i_m_rresp,
  input  logic                       i_m_rlast,
  input  logic [STRB_W-1:0]          i_m_ruser,

  // status
  output logic                       o_err_valid,
  input  logic                       i_err_ready,
  output err_evt_t                   o_err,
  output logic                       o_idle
);

endmodule
