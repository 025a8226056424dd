module bhm_port_group
  import bhm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // axi slave
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [    ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [AXI_SIZE_W-1:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic [  AXUSER_W-1:0] i_awuser,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [    DATA_W-1:0] i_wdata,
    input  logic [    STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [    ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [AXI_SIZE_W-1:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic [  AXUSER_W-1:0] i_aruser,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [    DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic [   RUSER_W-1:0] o_ruser,

    // line requests to the crossbar
    output logic                    o_wline_valid,
    output logic   [   SLICE_W-1:0] o_wline_slice,
    output wline_t                  o_wline,
    input  logic   [NUM_SLICES-1:0] i_wline_credit,
    output logic                    o_rline_valid,
    output logic   [   SLICE_W-1:0] o_rline_slice,
    output rline_t                  o_rline,
    input  logic   [NUM_SLICES-1:0] i_rline_credit,
    input  logic                    i_wcpl_valid,
    input  wcpl_t                   i_wcpl,

    // read data from the crossbar
    input  logic   i_place_valid,
    input  place_t i_place,
    output logic   o_pull_valid,
    input  logic   i_pull_ready,
    output pull_t  o_pull,
    input  logic   i_pdata_valid,
    input  pdata_t i_pdata,

    // ordering sideband, one lane per slice
    output ord_heads_t                  o_heads,
    input  logic       [NUM_SLICES-1:0] i_evt_valid,
    input  own_evt_t   [NUM_SLICES-1:0] i_evt,
    input  logic       [NUM_SLICES-1:0] i_rel_valid,
    input  rel_req_t   [NUM_SLICES-1:0] i_rel,
    output logic       [NUM_SLICES-1:0] o_rel_rsp_valid,
    output rel_rsp_t   [NUM_SLICES-1:0] o_rel_rsp,
    output logic                        o_commit_valid,
    output commit_t                     o_commit,

    // status
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_evt_t   o_err,
    output port_perf_t o_perf,
    output logic       o_idle
);

  // port to ordering unit
  logic                       ord_alloc_valid;
  ord_alloc_t                 ord_alloc;
  logic                       ord_bval_valid;
  ord_bval_t                  ord_bval;
  ord_heads_t                 heads;

  // port and read return
  logic                       rd_alloc_ready;
  logic        [RD_IDX_W-1:0] rd_alloc_idx;
  logic                       rd_alloc_valid;
  rd_alloc_t                  rd_alloc;
  logic                       rd_deliver_valid;
  logic                       rd_deliver_ready;
  rd_deliver_t                rd_deliver;

  assign o_heads = heads;

  bhm_port #(
      .PORT(PORT)
  ) u_port (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_awvalid         (i_awvalid),
      .o_awready         (o_awready),
      .i_awid            (i_awid),
      .i_awaddr          (i_awaddr),
      .i_awlen           (i_awlen),
      .i_awsize          (i_awsize),
      .i_awburst         (i_awburst),
      .i_awlock          (i_awlock),
      .i_awuser          (i_awuser),
      .i_wvalid          (i_wvalid),
      .o_wready          (o_wready),
      .i_wdata           (i_wdata),
      .i_wstrb           (i_wstrb),
      .i_wlast           (i_wlast),
      .o_bvalid          (o_bvalid),
      .i_bready          (i_bready),
      .o_bid             (o_bid),
      .o_bresp           (o_bresp),
      .i_arvalid         (i_arvalid),
      .o_arready         (o_arready),
      .i_arid            (i_arid),
      .i_araddr          (i_araddr),
      .i_arlen           (i_arlen),
      .i_arsize          (i_arsize),
      .i_arburst         (i_arburst),
      .i_arlock          (i_arlock),
      .i_aruser          (i_aruser),
      .o_rvalid          (o_rvalid),
      .i_rready          (i_rready),
      .o_rid             (o_rid),
      .o_rdata           (o_rdata),
      .o_rresp           (o_rresp),
      .o_rlast           (o_rlast),
      .o_ruser           (o_ruser),
      .o_ord_alloc_valid (ord_alloc_valid),
      .o_ord_alloc       (ord_alloc),
      .o_ord_bval_valid  (ord_bval_valid),
      .o_ord_bval        (ord_bval),
      .i_ord_heads       (heads),
      .o_wline_valid     (o_wline_valid),
      .o_wline_slice     (o_wline_slice),
      .o_wline           (o_wline),
      .i_wline_credit    (i_wline_credit),
      .o_rline_valid     (o_rline_valid),
      .o_rline_slice     (o_rline_slice),
      .o_rline           (o_rline),
      .i_rline_credit    (i_rline_credit),
      .i_wcpl_valid      (i_wcpl_valid),
      .i_wcpl            (i_wcpl),
      .i_rd_alloc_ready  (rd_alloc_ready),
      .i_rd_alloc_idx    (rd_alloc_idx),
      .o_rd_alloc_valid  (rd_alloc_valid),
      .o_rd_alloc        (rd_alloc),
      .i_rd_deliver_valid(rd_deliver_valid),
      .o_rd_deliver_ready(rd_deliver_ready),
      .i_rd_deliver      (rd_deliver),
      .o_err_valid       (o_err_valid),
      .i_err_ready       (i_err_ready),
      .o_err             (o_err),
      .o_perf            (o_perf),
      .o_idle            (o_idle)
  );

  bhm_ord #(
      .PORT(PORT)
  ) u_ord (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (ord_alloc_valid),
      .i_alloc        (ord_alloc),
      .i_bval_valid   (ord_bval_valid),
      .i_bval         (ord_bval),
      .o_heads        (heads),
      .i_evt_valid    (i_evt_valid),
      .i_evt          (i_evt),
      .i_rel_valid    (i_rel_valid),
      .i_rel          (i_rel),
      .o_rel_rsp_valid(o_rel_rsp_valid),
      .o_rel_rsp      (o_rel_rsp),
      .o_commit_valid (o_commit_valid),
      .o_commit       (o_commit)
  );

  bhm_dat #(
      .PORT(PORT)
  ) u_dat (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_heads        (heads),
      .o_alloc_ready  (rd_alloc_ready),
      .o_alloc_idx    (rd_alloc_idx),
      .i_alloc_valid  (rd_alloc_valid),
      .i_alloc        (rd_alloc),
      .i_place_valid  (i_place_valid),
      .i_place        (i_place),
      .o_pull_valid   (o_pull_valid),
      .i_pull_ready   (i_pull_ready),
      .o_pull         (o_pull),
      .i_pdata_valid  (i_pdata_valid),
      .i_pdata        (i_pdata),
      .o_deliver_valid(rd_deliver_valid),
      .i_deliver_ready(rd_deliver_ready),
      .o_deliver      (rd_deliver)
  );

endmodule
