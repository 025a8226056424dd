module bhm_top
  import bhm_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // root-port slaves: write address
    input  logic [NUM_PORTS-1:0]                 i_s_awvalid,
    output logic [NUM_PORTS-1:0]                 o_s_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] i_s_awid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] i_s_awaddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_awlen,
    input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] i_s_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] i_s_awburst,
    input  logic [NUM_PORTS-1:0]                 i_s_awlock,
    input  logic [NUM_PORTS-1:0][  AXUSER_W-1:0] i_s_awuser,

    // root-port slaves: write data
    input  logic [NUM_PORTS-1:0]             i_s_wvalid,
    output logic [NUM_PORTS-1:0]             o_s_wready,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0] i_s_wdata,
    input  logic [NUM_PORTS-1:0][STRB_W-1:0] i_s_wstrb,
    input  logic [NUM_PORTS-1:0]             i_s_wlast,

    // root-port slaves: write response
    output logic [NUM_PORTS-1:0]               o_s_bvalid,
    input  logic [NUM_PORTS-1:0]               i_s_bready,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] o_s_bid,
    output logic [NUM_PORTS-1:0][         1:0] o_s_bresp,

    // root-port slaves: read address
    input  logic [NUM_PORTS-1:0]                 i_s_arvalid,
    output logic [NUM_PORTS-1:0]                 o_s_arready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] i_s_arid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] i_s_araddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] i_s_arlen,
    input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] i_s_arsize,
    input  logic [NUM_PORTS-1:0][           1:0] i_s_arburst,
    input  logic [NUM_PORTS-1:0]                 i_s_arlock,
    input  logic [NUM_PORTS-1:0][  AXUSER_W-1:0] i_s_aruser,

    // root-port slaves: read data
    output logic [NUM_PORTS-1:0]               o_s_rvalid,
    input  logic [NUM_PORTS-1:0]               i_s_rready,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] o_s_rid,
    output logic [NUM_PORTS-1:0][  DATA_W-1:0] o_s_rdata,
    output logic [NUM_PORTS-1:0][         1:0] o_s_rresp,
    output logic [NUM_PORTS-1:0]               o_s_rlast,
    output logic [NUM_PORTS-1:0][ RUSER_W-1:0] o_s_ruser,

    // fabric: outbound snoop
    output logic [NUM_SLICES-1:0]                  o_osnp_valid,
    input  logic [NUM_SLICES-1:0]                  i_osnp_ready,
    output logic [NUM_SLICES-1:0][            1:0] o_osnp_type,
    output logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] o_osnp_addr,
    output logic [NUM_SLICES-1:0][  SNP_TAG_W-1:0] o_osnp_tag,

    // fabric: combined response
    input logic [NUM_SLICES-1:0]                i_cresp_valid,
    input logic [NUM_SLICES-1:0][          1:0] i_cresp_resp,
    input logic [NUM_SLICES-1:0][SNP_TAG_W-1:0] i_cresp_tag,

    // fabric: snoop data
    input logic [NUM_SLICES-1:0]                i_sdata_valid,
    input logic [NUM_SLICES-1:0][SNP_TAG_W-1:0] i_sdata_tag,
    input logic [NUM_SLICES-1:0][   DATA_W-1:0] i_sdata_data,
    input logic [NUM_SLICES-1:0][   STRB_W-1:0] i_sdata_poison,

    // fabric: inbound snoop
    input  logic [NUM_SLICES-1:0]                  i_isnp_valid,
    output logic [NUM_SLICES-1:0]                  o_isnp_ready,
    input  logic [NUM_SLICES-1:0]                  i_isnp_type,
    input  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] i_isnp_addr,
    input  logic [NUM_SLICES-1:0][  FAB_TAG_W-1:0] i_isnp_tag,

    // fabric: inbound response
    output logic [NUM_SLICES-1:0]                o_iresp_valid,
    output logic [NUM_SLICES-1:0]                o_iresp_resp,
    output logic [NUM_SLICES-1:0][FAB_TAG_W-1:0] o_iresp_tag,

    // memory masters: write address
    output logic [NUM_SLICES-1:0]                 o_m_awvalid,
    input  logic [NUM_SLICES-1:0]                 i_m_awready,
    output logic [NUM_SLICES-1:0][  MEM_ID_W-1:0] o_m_awid,
    output logic [NUM_SLICES-1:0][    ADDR_W-1:0] o_m_awaddr,
    output logic [NUM_SLICES-1:0][ AXI_LEN_W-1:0] o_m_awlen,
    output logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0] o_m_awsize,
    output logic [NUM_SLICES-1:0][           1:0] o_m_awburst,

    // memory masters: write data
    output logic [NUM_SLICES-1:0]             o_m_wvalid,
    input  logic [NUM_SLICES-1:0]             i_m_wready,
    output logic [NUM_SLICES-1:0][DATA_W-1:0] o_m_wdata,
    output logic [NUM_SLICES-1:0][STRB_W-1:0] o_m_wstrb,
    output logic [NUM_SLICES-1:0]             o_m_wlast,
    output logic [NUM_SLICES-1:0][STRB_W-1:0] o_m_wuser,

    // memory masters: write response
    input  logic [NUM_SLICES-1:0]               i_m_bvalid,
    output logic [NUM_SLICES-1:0]               o_m_bready,
    input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] i_m_bid,
    input  logic [NUM_SLICES-1:0][         1:0] i_m_bresp,

    // memory masters: read address
    output logic [NUM_SLICES-1:0]                 o_m_arvalid,
    input  logic [NUM_SLICES-1:0]                 i_m_arready,
    output logic [NUM_SLICES-1:0][  MEM_ID_W-1:0] o_m_arid,
    output logic [NUM_SLICES-1:0][    ADDR_W-1:0] o_m_araddr,
    output logic [NUM_SLICES-1:0][ AXI_LEN_W-1:0] o_m_arlen,
    output logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0] o_m_arsize,
    output logic [NUM_SLICES-1:0][           1:0] o_m_arburst,

    // memory masters: read data
    input  logic [NUM_SLICES-1:0]               i_m_rvalid,
    output logic [NUM_SLICES-1:0]               o_m_rready,
    input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0] i_m_rid,
    input  logic [NUM_SLICES-1:0][  DATA_W-1:0] i_m_rdata,
    input  logic [NUM_SLICES-1:0][         1:0] i_m_rresp,
    input  logic [NUM_SLICES-1:0]               i_m_rlast,
    input  logic [NUM_SLICES-1:0][  STRB_W-1:0] i_m_ruser,

    // registers
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic                    o_pready,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pslverr,

    // interrupts
    output logic o_irq_nonfatal,
    output logic o_irq_fatal
);

  // configuration and status
  cfg_t                                            cfg;
  logic        [    NUM_PORTS-1:0]                 port_idle;
  logic        [   NUM_SLICES-1:0]                 slice_idle;
  port_perf_t  [    NUM_PORTS-1:0]                 port_perf;
  slice_perf_t [   NUM_SLICES-1:0]                 slice_perf;
  logic        [NUM_ERR_CODES-1:0]                 err_count_evt;

  // error events
  logic        [    NUM_PORTS-1:0]                 port_err_valid;
  logic        [    NUM_PORTS-1:0]                 port_err_ready;
  err_evt_t    [    NUM_PORTS-1:0]                 port_err;
  logic        [   NUM_SLICES-1:0]                 slice_err_valid;
  logic        [   NUM_SLICES-1:0]                 slice_err_ready;
  err_evt_t    [   NUM_SLICES-1:0]                 slice_err;

  // error log access
  logic                                            log_pop;
  logic                                            log_valid;
  err_evt_t                                        log_head;
  logic        [             15:0]                 log_overflow;
  logic                                            first_valid;
  err_evt_t                                        first_err;
  logic                                            first_clear;
  logic        [              1:0]                 irq_status;
  logic        [              1:0]                 irq_clear;
  logic        [              1:0]                 irq_enable;

  // port to ordering unit
  logic        [    NUM_PORTS-1:0]                 ord_alloc_valid;
  ord_alloc_t  [    NUM_PORTS-1:0]                 ord_alloc;
  logic        [    NUM_PORTS-1:0]                 ord_bval_valid;
  ord_bval_t   [    NUM_PORTS-1:0]                 ord_bval;
  ord_heads_t  [    NUM_PORTS-1:0]                 ord_heads;

  // port to crossbar
  logic        [    NUM_PORTS-1:0]                 wline_valid;
  logic        [    NUM_PORTS-1:0][   SLICE_W-1:0] wline_slice;
  wline_t      [    NUM_PORTS-1:0]                 wline;
  logic        [    NUM_PORTS-1:0][NUM_SLICES-1:0] wline_credit;
  logic        [    NUM_PORTS-1:0]                 rline_valid;
  logic        [    NUM_PORTS-1:0][   SLICE_W-1:0] rline_slice;
  rline_t      [    NUM_PORTS-1:0]                 rline;
  logic        [    NUM_PORTS-1:0][NUM_SLICES-1:0] rline_credit;
  logic        [    NUM_PORTS-1:0]                 port_wcpl_valid;
  wcpl_t       [    NUM_PORTS-1:0]                 port_wcpl;

  // port and read return
  logic        [    NUM_PORTS-1:0]                 rd_alloc_ready;
  logic        [    NUM_PORTS-1:0][  RD_IDX_W-1:0] rd_alloc_idx;
  logic        [    NUM_PORTS-1:0]                 rd_alloc_valid;
  rd_alloc_t   [    NUM_PORTS-1:0]                 rd_alloc;
  logic        [    NUM_PORTS-1:0]                 rd_deliver_valid;
  logic        [    NUM_PORTS-1:0]                 rd_deliver_ready;
  rd_deliver_t [    NUM_PORTS-1:0]                 rd_deliver;

  // read return to crossbar
  logic        [    NUM_PORTS-1:0]                 port_place_valid;
  place_t      [    NUM_PORTS-1:0]                 port_place;
  logic        [    NUM_PORTS-1:0]                 port_pull_valid;
  logic        [    NUM_PORTS-1:0]                 port_pull_ready;
  pull_t       [    NUM_PORTS-1:0]                 port_pull;
  logic        [    NUM_PORTS-1:0]                 port_pdata_valid;
  pdata_t      [    NUM_PORTS-1:0]                 port_pdata;

  // ordering unit to crossbar
  logic        [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_evt_valid;
  own_evt_t    [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_evt;
  logic        [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_rel_valid;
  rel_req_t    [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_rel;
  logic        [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_rel_rsp_valid;
  rel_rsp_t    [    NUM_PORTS-1:0][NUM_SLICES-1:0] ord_rel_rsp;
  logic        [    NUM_PORTS-1:0]                 ord_commit_valid;
  commit_t     [    NUM_PORTS-1:0]                 ord_commit;

  // crossbar to slices
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] wq_valid;
  wline_t      [   NUM_SLICES-1:0][ NUM_PORTS-1:0] wq;
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] wq_pop;
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] rq_valid;
  rline_t      [   NUM_SLICES-1:0][ NUM_PORTS-1:0] rq;
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] rq_pop;
  logic        [   NUM_SLICES-1:0]                 slice_wcpl_valid;
  logic        [   NUM_SLICES-1:0]                 slice_wcpl_ready;
  wcpl_t       [   NUM_SLICES-1:0]                 slice_wcpl;
  logic        [   NUM_SLICES-1:0]                 slice_place_valid;
  logic        [   NUM_SLICES-1:0]                 slice_place_ready;
  place_t      [   NUM_SLICES-1:0]                 slice_place;
  logic        [   NUM_SLICES-1:0]                 slice_pull_valid;
  logic        [   NUM_SLICES-1:0]                 slice_pull_ready;
  pull_t       [   NUM_SLICES-1:0]                 slice_pull;
  logic        [   NUM_SLICES-1:0]                 slice_pdata_valid;
  logic        [   NUM_SLICES-1:0]                 slice_pdata_ready;
  pdata_t      [   NUM_SLICES-1:0]                 slice_pdata;
  logic        [   NUM_SLICES-1:0]                 slice_evt_valid;
  own_evt_t    [   NUM_SLICES-1:0]                 slice_evt;
  logic        [   NUM_SLICES-1:0]                 slice_rel_valid;
  rel_req_t    [   NUM_SLICES-1:0]                 slice_rel;
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_commit_valid;
  commit_t     [   NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_commit;
  logic        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_rel_rsp_valid;
  rel_rsp_t    [   NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_rel_rsp;
  seq_t        [   NUM_SLICES-1:0][ NUM_PORTS-1:0] slice_heads;

  // fabric channels as structs
  osnp_t       [   NUM_SLICES-1:0]                 osnp;
  cresp_t      [   NUM_SLICES-1:0]                 cresp;
  sdata_t      [   NUM_SLICES-1:0]                 sdata;
  isnp_t       [   NUM_SLICES-1:0]                 isnp;
  iresp_t      [   NUM_SLICES-1:0]                 iresp;

  // root ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bhm_port #(
        .PORT(p)
    ) u_port (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .i_awvalid         (i_s_awvalid[p]),
        .o_awready         (o_s_awready[p]),
        .i_awid            (i_s_awid[p]),
        .i_awaddr          (i_s_awaddr[p]),
        .i_awlen           (i_s_awlen[p]),
        .i_awsize          (i_s_awsize[p]),
        .i_awburst         (i_s_awburst[p]),
        .i_awlock          (i_s_awlock[p]),
        .i_awuser          (i_s_awuser[p]),
        .i_wvalid          (i_s_wvalid[p]),
        .o_wready          (o_s_wready[p]),
        .i_wdata           (i_s_wdata[p]),
        .i_wstrb           (i_s_wstrb[p]),
        .i_wlast           (i_s_wlast[p]),
        .o_bvalid          (o_s_bvalid[p]),
        .i_bready          (i_s_bready[p]),
        .o_bid             (o_s_bid[p]),
        .o_bresp           (o_s_bresp[p]),
        .i_arvalid         (i_s_arvalid[p]),
        .o_arready         (o_s_arready[p]),
        .i_arid            (i_s_arid[p]),
        .i_araddr          (i_s_araddr[p]),
        .i_arlen           (i_s_arlen[p]),
        .i_arsize          (i_s_arsize[p]),
        .i_arburst         (i_s_arburst[p]),
        .i_arlock          (i_s_arlock[p]),
        .i_aruser          (i_s_aruser[p]),
        .o_rvalid          (o_s_rvalid[p]),
        .i_rready          (i_s_rready[p]),
        .o_rid             (o_s_rid[p]),
        .o_rdata           (o_s_rdata[p]),
        .o_rresp           (o_s_rresp[p]),
        .o_rlast           (o_s_rlast[p]),
        .o_ruser           (o_s_ruser[p]),
        .o_ord_alloc_valid (ord_alloc_valid[p]),
        .o_ord_alloc       (ord_alloc[p]),
        .o_ord_bval_valid  (ord_bval_valid[p]),
        .o_ord_bval        (ord_bval[p]),
        .i_ord_heads       (ord_heads[p]),
        .o_wline_valid     (wline_valid[p]),
        .o_wline_slice     (wline_slice[p]),
        .o_wline           (wline[p]),
        .i_wline_credit    (wline_credit[p]),
        .o_rline_valid     (rline_valid[p]),
        .o_rline_slice     (rline_slice[p]),
        .o_rline           (rline[p]),
        .i_rline_credit    (rline_credit[p]),
        .i_wcpl_valid      (port_wcpl_valid[p]),
        .i_wcpl            (port_wcpl[p]),
        .i_rd_alloc_ready  (rd_alloc_ready[p]),
        .i_rd_alloc_idx    (rd_alloc_idx[p]),
        .o_rd_alloc_valid  (rd_alloc_valid[p]),
        .o_rd_alloc        (rd_alloc[p]),
        .i_rd_deliver_valid(rd_deliver_valid[p]),
        .o_rd_deliver_ready(rd_deliver_ready[p]),
        .i_rd_deliver      (rd_deliver[p]),
        .o_err_valid       (port_err_valid[p]),
        .i_err_ready       (port_err_ready[p]),
        .o_err             (port_err[p]),
        .o_perf            (port_perf[p]),
        .o_idle            (port_idle[p])
    );

    bhm_ord #(
        .PORT(p)
    ) u_ord (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_alloc_valid  (ord_alloc_valid[p]),
        .i_alloc        (ord_alloc[p]),
        .i_bval_valid   (ord_bval_valid[p]),
        .i_bval         (ord_bval[p]),
        .o_heads        (ord_heads[p]),
        .i_evt_valid    (ord_evt_valid[p]),
        .i_evt          (ord_evt[p]),
        .i_rel_valid    (ord_rel_valid[p]),
        .i_rel          (ord_rel[p]),
        .o_rel_rsp_valid(ord_rel_rsp_valid[p]),
        .o_rel_rsp      (ord_rel_rsp[p]),
        .o_commit_valid (ord_commit_valid[p]),
        .o_commit       (ord_commit[p])
    );

    bhm_dat #(
        .PORT(p)
    ) u_dat (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_heads        (ord_heads[p]),
        .o_alloc_ready  (rd_alloc_ready[p]),
        .o_alloc_idx    (rd_alloc_idx[p]),
        .i_alloc_valid  (rd_alloc_valid[p]),
        .i_alloc        (rd_alloc[p]),
        .i_place_valid  (port_place_valid[p]),
        .i_place        (port_place[p]),
        .o_pull_valid   (port_pull_valid[p]),
        .i_pull_ready   (port_pull_ready[p]),
        .o_pull         (port_pull[p]),
        .i_pdata_valid  (port_pdata_valid[p]),
        .i_pdata        (port_pdata[p]),
        .o_deliver_valid(rd_deliver_valid[p]),
        .i_deliver_ready(rd_deliver_ready[p]),
        .o_deliver      (rd_deliver[p])
    );
  end

  bhm_xbar u_xbar (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_wline_valid        (wline_valid),
      .i_wline_slice        (wline_slice),
      .i_wline              (wline),
      .o_wline_credit       (wline_credit),
      .i_rline_valid        (rline_valid),
      .i_rline_slice        (rline_slice),
      .i_rline              (rline),
      .o_rline_credit       (rline_credit),
      .o_wq_valid           (wq_valid),
      .o_wq                 (wq),
      .i_wq_pop             (wq_pop),
      .o_rq_valid           (rq_valid),
      .o_rq                 (rq),
      .i_rq_pop             (rq_pop),
      .i_slice_wcpl_valid   (slice_wcpl_valid),
      .o_slice_wcpl_ready   (slice_wcpl_ready),
      .i_slice_wcpl         (slice_wcpl),
      .o_port_wcpl_valid    (port_wcpl_valid),
      .o_port_wcpl          (port_wcpl),
      .i_slice_place_valid  (slice_place_valid),
      .o_slice_place_ready  (slice_place_ready),
      .i_slice_place        (slice_place),
      .o_port_place_valid   (port_place_valid),
      .o_port_place         (port_place),
      .i_port_pull_valid    (port_pull_valid),
      .o_port_pull_ready    (port_pull_ready),
      .i_port_pull          (port_pull),
      .o_slice_pull_valid   (slice_pull_valid),
      .i_slice_pull_ready   (slice_pull_ready),
      .o_slice_pull         (slice_pull),
      .i_slice_pdata_valid  (slice_pdata_valid),
      .o_slice_pdata_ready  (slice_pdata_ready),
      .i_slice_pdata        (slice_pdata),
      .o_port_pdata_valid   (port_pdata_valid),
      .o_port_pdata         (port_pdata),
      .i_slice_evt_valid    (slice_evt_valid),
      .i_slice_evt          (slice_evt),
      .o_ord_evt_valid      (ord_evt_valid),
      .o_ord_evt            (ord_evt),
      .i_slice_rel_valid    (slice_rel_valid),
      .i_slice_rel          (slice_rel),
      .o_ord_rel_valid      (ord_rel_valid),
      .o_ord_rel            (ord_rel),
      .i_ord_rel_rsp_valid  (ord_rel_rsp_valid),
      .i_ord_rel_rsp        (ord_rel_rsp),
      .o_slice_rel_rsp_valid(slice_rel_rsp_valid),
      .o_slice_rel_rsp      (slice_rel_rsp),
      .i_ord_commit_valid   (ord_commit_valid),
      .i_ord_commit         (ord_commit),
      .o_slice_commit_valid (slice_commit_valid),
      .o_slice_commit       (slice_commit),
      .i_ord_heads          (ord_heads),
      .o_slice_heads        (slice_heads)
  );

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign o_osnp_type[s] = osnp[s].kind;
    assign o_osnp_addr[s] = osnp[s].addr;
    assign o_osnp_tag[s] = osnp[s].tag;
    assign cresp[s].resp = cresp_e'(i_cresp_resp[s]);
    assign cresp[s].tag = i_cresp_tag[s];
    assign sdata[s].tag = i_sdata_tag[s];
    assign sdata[s].data = i_sdata_data[s];
    assign sdata[s].poison = i_sdata_poison[s];
    assign isnp[s].kind = isnp_type_e'(i_isnp_type[s]);
    assign isnp[s].addr = i_isnp_addr[s];
    assign isnp[s].tag = i_isnp_tag[s];
    assign o_iresp_resp[s] = iresp[s].resp;
    assign o_iresp_tag[s] = iresp[s].tag;

    bhm_slice #(
        .SLICE (s),
        .RD_TRK(RD_TRK),
        .WR_TRK(WR_TRK)
    ) u_slice (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wq_valid     (wq_valid[s]),
        .i_wq           (wq[s]),
        .o_wq_pop       (wq_pop[s]),
        .i_rq_valid     (rq_valid[s]),
        .i_rq           (rq[s]),
        .o_rq_pop       (rq_pop[s]),
        .o_wcpl_valid   (slice_wcpl_valid[s]),
        .i_wcpl_ready   (slice_wcpl_ready[s]),
        .o_wcpl         (slice_wcpl[s]),
        .o_place_valid  (slice_place_valid[s]),
        .i_place_ready  (slice_place_ready[s]),
        .o_place        (slice_place[s]),
        .i_pull_valid   (slice_pull_valid[s]),
        .o_pull_ready   (slice_pull_ready[s]),
        .i_pull         (slice_pull[s]),
        .o_pdata_valid  (slice_pdata_valid[s]),
        .i_pdata_ready  (slice_pdata_ready[s]),
        .o_pdata        (slice_pdata[s]),
        .o_evt_valid    (slice_evt_valid[s]),
        .o_evt          (slice_evt[s]),
        .o_rel_valid    (slice_rel_valid[s]),
        .o_rel          (slice_rel[s]),
        .i_rel_rsp_valid(slice_rel_rsp_valid[s]),
        .i_rel_rsp      (slice_rel_rsp[s]),
        .i_commit_valid (slice_commit_valid[s]),
        .i_commit       (slice_commit[s]),
        .i_heads        (slice_heads[s]),
        .o_osnp_valid   (o_osnp_valid[s]),
        .i_osnp_ready   (i_osnp_ready[s]),
        .o_osnp         (osnp[s]),
        .i_cresp_valid  (i_cresp_valid[s]),
        .i_cresp        (cresp[s]),
        .i_sdata_valid  (i_sdata_valid[s]),
        .i_sdata        (sdata[s]),
        .i_isnp_valid   (i_isnp_valid[s]),
        .o_isnp_ready   (o_isnp_ready[s]),
        .i_isnp         (isnp[s]),
        .o_iresp_valid  (o_iresp_valid[s]),
        .o_iresp        (iresp[s]),
        .o_m_awvalid    (o_m_awvalid[s]),
        .i_m_awready    (i_m_awready[s]),
        .o_m_awid       (o_m_awid[s]),
        .o_m_awaddr     (o_m_awaddr[s]),
        .o_m_awlen      (o_m_awlen[s]),
        .o_m_awsize     (o_m_awsize[s]),
        .o_m_awburst    (o_m_awburst[s]),
        .o_m_wvalid     (o_m_wvalid[s]),
        .i_m_wready     (i_m_wready[s]),
        .o_m_wdata      (o_m_wdata[s]),
        .o_m_wstrb      (o_m_wstrb[s]),
        .o_m_wlast      (o_m_wlast[s]),
        .o_m_wuser      (o_m_wuser[s]),
        .i_m_bvalid     (i_m_bvalid[s]),
        .o_m_bready     (o_m_bready[s]),
        .i_m_bid        (i_m_bid[s]),
        .i_m_bresp      (i_m_bresp[s]),
        .o_m_arvalid    (o_m_arvalid[s]),
        .i_m_arready    (i_m_arready[s]),
        .o_m_arid       (o_m_arid[s]),
        .o_m_araddr     (o_m_araddr[s]),
        .o_m_arlen      (o_m_arlen[s]),
        .o_m_arsize     (o_m_arsize[s]),
        .o_m_arburst    (o_m_arburst[s]),
        .i_m_rvalid     (i_m_rvalid[s]),
        .o_m_rready     (o_m_rready[s]),
        .i_m_rid        (i_m_rid[s]),
        .i_m_rdata      (i_m_rdata[s]),
        .i_m_rresp      (i_m_rresp[s]),
        .i_m_rlast      (i_m_rlast[s]),
        .i_m_ruser      (i_m_ruser[s]),
        .o_err_valid    (slice_err_valid[s]),
        .i_err_ready    (slice_err_ready[s]),
        .o_err          (slice_err[s]),
        .o_perf         (slice_perf[s]),
        .o_idle         (slice_idle[s])
    );
  end

  bhm_err u_err (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_port_err_valid (port_err_valid),
      .o_port_err_ready (port_err_ready),
      .i_port_err       (port_err),
      .i_slice_err_valid(slice_err_valid),
      .o_slice_err_ready(slice_err_ready),
      .i_slice_err      (slice_err),
      .i_log_pop        (log_pop),
      .o_log_valid      (log_valid),
      .o_log_head       (log_head),
      .o_log_overflow   (log_overflow),
      .i_first_clear    (first_clear),
      .o_first_valid    (first_valid),
      .o_first_err      (first_err),
      .i_irq_enable     (irq_enable),
      .i_irq_clear      (irq_clear),
      .o_irq_status     (irq_status),
      .o_count_evt      (err_count_evt),
      .o_irq_nonfatal   (o_irq_nonfatal),
      .o_irq_fatal      (o_irq_fatal)
  );

  bhm_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_pready      (o_pready),
      .o_prdata      (o_prdata),
      .o_pslverr     (o_pslverr),
      .o_cfg         (cfg),
      .i_port_idle   (port_idle),
      .i_slice_idle  (slice_idle),
      .i_port_perf   (port_perf),
      .i_slice_perf  (slice_perf),
      .i_err_count   (err_count_evt),
      .o_log_pop     (log_pop),
      .i_log_valid   (log_valid),
      .i_log_head    (log_head),
      .i_log_overflow(log_overflow),
      .o_first_clear (first_clear),
      .i_first_valid (first_valid),
      .i_first_err   (first_err),
      .o_irq_enable  (irq_enable),
      .o_irq_clear   (irq_clear),
      .i_irq_status  (irq_status)
  );

endmodule
