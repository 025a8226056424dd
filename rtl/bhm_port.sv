module bhm_port
  import bhm_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  cfg_t                       i_cfg,

  // axi slave
  input  logic                       i_awvalid,
  output logic                       o_awready,
  input  logic [AXI_ID_W-1:0]        i_awid,
  input  logic [ADDR_W-1:0]          i_awaddr,
  input  logic [AXI_LEN_W-1:0]       i_awlen,
  input  logic [AXI_SIZE_W-1:0]      i_awsize,
  input  logic [1:0]                 i_awburst,
  input  logic                       i_awlock,
  input  logic [AXUSER_W-1:0]        i_awuser,
  input  logic                       i_wvalid,
  output logic                       o_wready,
  input  logic [DATA_W-1:0]          i_wdata,
  input  logic [STRB_W-1:0]          i_wstrb,
  input  logic                       i_wlast,
  output logic                       o_bvalid,
  input  logic                       i_bready,
  output logic [AXI_ID_W-1:0]        o_bid,
  output logic [1:0]                 o_bresp,
  input  logic                       i_arvalid,
  output logic                       o_arready,
  input  logic [AXI_ID_W-1:0]        i_arid,
  input  logic [ADDR_W-1:0]          i_araddr,
  input  logic [AXI_LEN_W-1:0]       i_arlen,
  input  logic [AXI_SIZE_W-1:0]      i_arsize,
  input  logic [1:0]                 i_arburst,
  input  logic                       i_arlock,
  input  logic [AXUSER_W-1:0]        i_aruser,
  output logic                       o_rvalid,
  input  logic                       i_rready,
  output logic [AXI_ID_W-1:0]        o_rid,
  output logic [DATA_W-1:0]          o_rdata,
  output logic [1:0]                 o_rresp,
  output logic                       o_rlast,
  output logic [RUSER_W-1:0]         o_ruser,

  // ordering unit
  output logic                       o_ord_alloc_valid,
  output ord_alloc_t                 o_ord_alloc,
  output logic                       o_ord_bval_valid,
  output ord_bval_t                  o_ord_bval,
  input  ord_heads_t                 i_ord_heads,

  // line requests to the crossbar
  output logic                       o_wline_valid,
  output logic [SLICE_W-1:0]         o_wline_slice,
  output wline_t                     o_wline,
  input  logic [NUM_SLICES-1:0]      i_wline_credit,
  output logic                       o_rline_valid,
  output logic [SLICE_W-1:0]         o_rline_slice,
  output rline_t                     o_rline,
  input  logic [NUM_SLICES-1:0]      i_rline_credit,

  // write line completions
  input  logic                       i_wcpl_valid,
  input  wcpl_t                      i_wcpl,

  // read return unit
  input  logic                       i_rd_alloc_ready,
  input  logic [RD_IDX_W-1:0]        i_rd_alloc_idx,
  output logic                       o_rd_alloc_valid,
  output rd_alloc_t                  o_rd_alloc,
  input  logic                       i_rd_deliver_valid,
  output logic                       o_rd_deliver_ready,
  input  rd_deliver_t                i_rd_deliver,

  // status
  output logic                       o_err_valid,
  input  logic                       i_err_ready,
  output err_evt_t                   o_err,
  output port_perf_t                 o_perf,
  output logic                       o_idle
);

endmodule
