module bhm_slice
  import bhm_pkg::*;
#(
  parameter int SLICE  = 0,
  parameter int RD_TRK = NUM_RD_TRK,
  parameter int WR_TRK = NUM_WR_TRK
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // request queue heads, one per port
  input  logic [NUM_PORTS-1:0]       i_wq_valid,
  input  wline_t [NUM_PORTS-1:0]     i_wq,
  output logic [NUM_PORTS-1:0]       o_wq_pop,
  input  logic [NUM_PORTS-1:0]       i_rq_valid,
  input  rline_t [NUM_PORTS-1:0]     i_rq,
  output logic [NUM_PORTS-1:0]       o_rq_pop,

  // responses to the ports
  output logic                       o_wcpl_valid,
  input  logic                       i_wcpl_ready,
  output wcpl_t                      o_wcpl,
  output logic                       o_rrdy_valid,
  input  logic                       i_rrdy_ready,
  output rrdy_t                      o_rrdy,
  input  logic                       i_pull_valid,
  output logic                       o_pull_ready,
  input  pull_t                      i_pull,
  output logic                       o_pdata_valid,
  input  logic                       i_pdata_ready,
  output pdata_t                     o_pdata,

  // ordering sideband
  output logic                       o_evt_valid,
  output own_evt_t                   o_evt,
  output logic                       o_rel_valid,
  output rel_req_t                   o_rel,
  input  logic [NUM_PORTS-1:0]       i_rel_rsp_valid,
  input  rel_rsp_t [NUM_PORTS-1:0]   i_rel_rsp,
  input  logic [NUM_PORTS-1:0]       i_commit_valid,
  input  commit_t [NUM_PORTS-1:0]    i_commit,
  input  seq_t [NUM_PORTS-1:0]       i_heads,

  // fabric
  output logic                       o_osnp_valid,
  input  logic                       i_osnp_ready,
  output osnp_t                      o_osnp,
  input  logic                       i_cresp_valid,
  input  cresp_t                     i_cresp,
  input  logic                       i_sdata_valid,
  input  sdata_t                     i_sdata,
  input  logic                       i_isnp_valid,
  output logic                       o_isnp_ready,
  input  isnp_t                      i_isnp,
  output logic                       o_iresp_valid,
  output iresp_t                     o_iresp,

  // memory master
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
  output slice_perf_t                o_perf,
  output logic                       o_idle
);

endmodule
