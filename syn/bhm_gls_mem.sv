// stands for bhm_mem in the gate-level top testbench, so that every slice runs the netlist
// synthesized for its own SLICE value
module bhm_mem
  import bhm_pkg::*;
#(
    parameter int SLICE  = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // line reads
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  mrd_req_t i_rd,
    output logic     o_rd_rsp_valid,
    output mrd_rsp_t o_rd_rsp,

    // speculative reads leave at the handshake of their snoop
    input  logic  i_osnp_valid,
    input  logic  i_osnp_ready,
    input  osnp_t i_osnp,
    input  logic  i_osnp_spec,
    output logic  o_spec_room,

    // line writes
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  mwr_req_t i_wr,
    output logic     o_wr_hs_valid,
    output mwr_hs_t  o_wr_hs,
    output logic     o_wr_rsp_valid,
    output mwr_rsp_t o_wr_rsp,

    // axi master
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [  MEM_ID_W-1:0] o_m_awid,
    output logic [    ADDR_W-1:0] o_m_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_awlen,
    output logic [AXI_SIZE_W-1:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    output logic [    DATA_W-1:0] o_m_wdata,
    output logic [    STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    output logic [    STRB_W-1:0] o_m_wuser,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    input  logic [  MEM_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    output logic [  MEM_ID_W-1:0] o_m_arid,
    output logic [    ADDR_W-1:0] o_m_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_arlen,
    output logic [AXI_SIZE_W-1:0] o_m_arsize,
    output logic [           1:0] o_m_arburst,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready,
    input  logic [  MEM_ID_W-1:0] i_m_rid,
    input  logic [    DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,
    input  logic [    STRB_W-1:0] i_m_ruser,

    // status
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_idle
);

  // the netlists are those of the default tracker counts
  if (RD_TRK != NUM_RD_TRK || WR_TRK != NUM_WR_TRK || SLICE < 0 || SLICE > 3) begin : g_bad
    $error("no memory master netlist for slice %0d at %0d read and %0d write trackers", SLICE,
           RD_TRK, WR_TRK);
  end

`define BHM_GLS_MEM_PORTS \
  .i_clk         (i_clk), \
  .i_rst_n       (i_rst_n), \
  .i_rd_valid    (i_rd_valid), \
  .o_rd_ready    (o_rd_ready), \
  .i_rd          (i_rd), \
  .o_rd_rsp_valid(o_rd_rsp_valid), \
  .o_rd_rsp      (o_rd_rsp), \
  .i_osnp_valid  (i_osnp_valid), \
  .i_osnp_ready  (i_osnp_ready), \
  .i_osnp        (i_osnp), \
  .i_osnp_spec   (i_osnp_spec), \
  .o_spec_room   (o_spec_room), \
  .i_wr_valid    (i_wr_valid), \
  .o_wr_ready    (o_wr_ready), \
  .i_wr          (i_wr), \
  .o_wr_hs_valid (o_wr_hs_valid), \
  .o_wr_hs       (o_wr_hs), \
  .o_wr_rsp_valid(o_wr_rsp_valid), \
  .o_wr_rsp      (o_wr_rsp), \
  .o_m_awvalid   (o_m_awvalid), \
  .i_m_awready   (i_m_awready), \
  .o_m_awid      (o_m_awid), \
  .o_m_awaddr    (o_m_awaddr), \
  .o_m_awlen     (o_m_awlen), \
  .o_m_awsize    (o_m_awsize), \
  .o_m_awburst   (o_m_awburst), \
  .o_m_wvalid    (o_m_wvalid), \
  .i_m_wready    (i_m_wready), \
  .o_m_wdata     (o_m_wdata), \
  .o_m_wstrb     (o_m_wstrb), \
  .o_m_wlast     (o_m_wlast), \
  .o_m_wuser     (o_m_wuser), \
  .i_m_bvalid    (i_m_bvalid), \
  .o_m_bready    (o_m_bready), \
  .i_m_bid       (i_m_bid), \
  .i_m_bresp     (i_m_bresp), \
  .o_m_arvalid   (o_m_arvalid), \
  .i_m_arready   (i_m_arready), \
  .o_m_arid      (o_m_arid), \
  .o_m_araddr    (o_m_araddr), \
  .o_m_arlen     (o_m_arlen), \
  .o_m_arsize    (o_m_arsize), \
  .o_m_arburst   (o_m_arburst), \
  .i_m_rvalid    (i_m_rvalid), \
  .o_m_rready    (o_m_rready), \
  .i_m_rid       (i_m_rid), \
  .i_m_rdata     (i_m_rdata), \
  .i_m_rresp     (i_m_rresp), \
  .i_m_rlast     (i_m_rlast), \
  .i_m_ruser     (i_m_ruser), \
  .o_err_valid   (o_err_valid), \
  .i_err_ready   (i_err_ready), \
  .o_err         (o_err), \
  .o_idle        (o_idle)

  if (SLICE == 0) begin : g_slice0
    bhm_mem_slice0 u_gate (`BHM_GLS_MEM_PORTS);
  end else if (SLICE == 1) begin : g_slice1
    bhm_mem_slice1 u_gate (`BHM_GLS_MEM_PORTS);
  end else if (SLICE == 2) begin : g_slice2
    bhm_mem_slice2 u_gate (`BHM_GLS_MEM_PORTS);
  end else begin : g_slice3
    bhm_mem_slice3 u_gate (`BHM_GLS_MEM_PORTS);
  end

`undef BHM_GLS_MEM_PORTS

endmodule
