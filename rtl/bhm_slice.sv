module bhm_slice
  import bhm_pkg::*;
#(
    parameter int SLICE  = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // request queue heads, one per port
    input  logic   [NUM_PORTS-1:0] i_wq_valid,
    input  wline_t [NUM_PORTS-1:0] i_wq,
    output logic   [NUM_PORTS-1:0] o_wq_pop,
    input  logic   [NUM_PORTS-1:0] i_rq_valid,
    input  rline_t [NUM_PORTS-1:0] i_rq,
    output logic   [NUM_PORTS-1:0] o_rq_pop,

    // responses to the ports
    output logic   o_wcpl_valid,
    input  logic   i_wcpl_ready,
    output wcpl_t  o_wcpl,
    output logic   o_place_valid,
    input  logic   i_place_ready,
    output place_t o_place,
    input  logic   i_pull_valid,
    output logic   o_pull_ready,
    input  pull_t  i_pull,
    output logic   o_pdata_valid,
    input  logic   i_pdata_ready,
    output pdata_t o_pdata,

    // ordering sideband
    output logic                     o_evt_valid,
    output own_evt_t                 o_evt,
    output logic                     o_rel_valid,
    output rel_req_t                 o_rel,
    input  logic     [NUM_PORTS-1:0] i_rel_rsp_valid,
    input  rel_rsp_t [NUM_PORTS-1:0] i_rel_rsp,
    input  logic     [NUM_PORTS-1:0] i_commit_valid,
    input  commit_t  [NUM_PORTS-1:0] i_commit,
    input  seq_t     [NUM_PORTS-1:0] i_heads,

    // fabric
    output logic   o_osnp_valid,
    input  logic   i_osnp_ready,
    output osnp_t  o_osnp,
    input  logic   i_cresp_valid,
    input  cresp_t i_cresp,
    input  logic   i_sdata_valid,
    input  sdata_t i_sdata,
    input  logic   i_isnp_valid,
    output logic   o_isnp_ready,
    input  isnp_t  i_isnp,
    output logic   o_iresp_valid,
    output iresp_t o_iresp,

    // memory master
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
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_evt_t    o_err,
    output slice_perf_t o_perf,
    output logic        o_idle
);

  // slice-internal channels
  logic                                     snp_req_valid;
  logic                                     snp_req_ready;
  snp_req_t                                 snp_req;
  logic                                     snp_rsp_valid;
  snp_rsp_t                                 snp_rsp;
  logic                                     qend_valid;
  trk_idx_t                                 qend_trk;
  logic                                     qend_late;
  logic                                     snp_issued_valid;
  trk_idx_t                                 snp_issued_trk;
  logic                                     osnp_spec;
  logic                                     spec_room;
  logic                                     mrd_valid;
  logic                                     mrd_ready;
  mrd_req_t                                 mrd;
  logic                                     mrd_rsp_valid;
  mrd_rsp_t                                 mrd_rsp;
  logic                                     mwr_valid;
  logic                                     mwr_ready;
  mwr_req_t                                 mwr;
  logic                                     mwr_hs_valid;
  mwr_hs_t                                  mwr_hs;
  logic                                     mwr_rsp_valid;
  mwr_rsp_t                                 mwr_rsp;

  // tracker table to line buffers
  logic                                     wa_valid;
  bhm_trk_pkg::wr_alloc_t                   wa;
  logic                   [     WR_TRK-1:0] owned;
  logic                   [     WR_TRK-1:0] failed;
  logic                   [     WR_TRK-1:0] qdone;
  logic                   [     WR_TRK-1:0] yield;
  logic                   [     WR_TRK-1:0] wfree;
  logic                   [     WR_TRK-1:0] wrequeue;
  logic                                     rrf_valid;
  logic                                     rrf_ready;
  bhm_trk_pkg::mwr_cmd_t                    rrf;
  logic                                     keep_valid;
  logic                   [   RD_TRK_W-1:0] keep_r;
  logic                                     pd_valid;
  bhm_trk_pkg::pd_cmd_t                     pd;
  logic                                     pd_credit;
  logic                                     pd_read;
  logic                   [   RD_TRK_W-1:0] pd_read_r;
  logic                                     ilk_valid;
  logic                                     ilk_ready;
  bhm_trk_pkg::ilk_req_t                    ilk;
  logic                                     ilk_rsp_valid;
  bhm_trk_pkg::ilk_rsp_t                    ilk_rsp;
  logic                   [INSNP_DEPTH-1:0] isnp_busy;
  line_addr_t             [INSNP_DEPTH-1:0] isnp_addr;

  // status from the units
  logic                   [            2:0] err_valid;
  logic                   [            2:0] err_ready;
  err_evt_t               [            2:0] err;
  logic                   [            2:0] perf_snoop;
  logic                   [            2:0] perf_cresp;
  logic                                     perf_timeout;
  logic                                     perf_refetch;
  logic                                     perf_replay;
  logic                                     perf_insnp;
  logic                                     perf_release;
  logic                                     perf_stall;
  logic                                     trk_idle;
  logic                                     own_idle;
  logic                                     snp_idle;
  logic                                     mem_idle;

  bhm_trk #(
      .SLICE (SLICE),
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_trk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wq_valid        (i_wq_valid),
      .i_wq              (i_wq),
      .o_wq_pop          (o_wq_pop),
      .i_rq_valid        (i_rq_valid),
      .i_rq              (i_rq),
      .o_rq_pop          (o_rq_pop),
      .i_heads           (i_heads),
      .o_snp_valid       (snp_req_valid),
      .i_snp_ready       (snp_req_ready),
      .o_snp             (snp_req),
      .i_snp_rsp_valid   (snp_rsp_valid),
      .i_snp_rsp         (snp_rsp),
      .i_snp_issued_valid(snp_issued_valid),
      .i_snp_issued_trk  (snp_issued_trk),
      .i_qend_valid      (qend_valid),
      .i_qend_trk        (qend_trk),
      .i_qend_late       (qend_late),
      .o_mrd_valid       (mrd_valid),
      .i_mrd_ready       (mrd_ready),
      .o_mrd             (mrd),
      .i_mrd_rsp_valid   (mrd_rsp_valid),
      .i_mrd_rsp         (mrd_rsp),
      .i_mwr_hs_valid    (mwr_hs_valid),
      .i_mwr_hs          (mwr_hs),
      .o_place_valid     (o_place_valid),
      .i_place_ready     (i_place_ready),
      .o_place           (o_place),
      .i_pull_valid      (i_pull_valid),
      .o_pull_ready      (o_pull_ready),
      .i_pull            (i_pull),
      .o_wa_valid        (wa_valid),
      .o_wa              (wa),
      .o_owned           (owned),
      .o_failed          (failed),
      .o_qdone           (qdone),
      .o_yield           (yield),
      .i_wfree           (wfree),
      .i_wrequeue        (wrequeue),
      .o_rrf_valid       (rrf_valid),
      .i_rrf_ready       (rrf_ready),
      .o_rrf             (rrf),
      .o_keep_valid      (keep_valid),
      .o_keep_r          (keep_r),
      .o_pd_valid        (pd_valid),
      .o_pd              (pd),
      .i_pd_credit       (pd_credit),
      .i_pd_read         (pd_read),
      .i_pd_read_r       (pd_read_r),
      .i_ilk_valid       (ilk_valid),
      .o_ilk_ready       (ilk_ready),
      .i_ilk             (ilk),
      .o_ilk_rsp_valid   (ilk_rsp_valid),
      .o_ilk_rsp         (ilk_rsp),
      .i_isnp_busy       (isnp_busy),
      .i_isnp_addr       (isnp_addr),
      .o_err_valid       (err_valid[0]),
      .i_err_ready       (err_ready[0]),
      .o_err             (err[0]),
      .o_perf_refetch    (perf_refetch),
      .o_perf_replay     (perf_replay),
      .o_idle            (trk_idle)
  );

  bhm_own #(
      .SLICE (SLICE),
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_own (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wa_valid     (wa_valid),
      .i_wa           (wa),
      .i_owned        (owned),
      .i_failed       (failed),
      .i_qdone        (qdone),
      .i_yield        (yield),
      .o_wfree        (wfree),
      .o_wrequeue     (wrequeue),
      .i_keep_valid   (keep_valid),
      .i_keep_r       (keep_r),
      .i_rrf_valid    (rrf_valid),
      .o_rrf_ready    (rrf_ready),
      .i_rrf          (rrf),
      .i_pd_valid     (pd_valid),
      .i_pd           (pd),
      .o_pd_credit    (pd_credit),
      .o_pd_read      (pd_read),
      .o_pd_read_r    (pd_read_r),
      .o_ilk_valid    (ilk_valid),
      .i_ilk_ready    (ilk_ready),
      .o_ilk          (ilk),
      .i_ilk_rsp_valid(ilk_rsp_valid),
      .i_ilk_rsp      (ilk_rsp),
      .o_isnp_busy    (isnp_busy),
      .o_isnp_addr    (isnp_addr),
      .i_snp_rsp_valid(snp_rsp_valid),
      .i_snp_rsp      (snp_rsp),
      .i_mrd_rsp_valid(mrd_rsp_valid),
      .i_mrd_rsp      (mrd_rsp),
      .o_mwr_valid    (mwr_valid),
      .i_mwr_ready    (mwr_ready),
      .o_mwr          (mwr),
      .i_mwr_hs_valid (mwr_hs_valid),
      .i_mwr_hs       (mwr_hs),
      .i_mwr_rsp_valid(mwr_rsp_valid),
      .i_mwr_rsp      (mwr_rsp),
      .o_evt_valid    (o_evt_valid),
      .o_evt          (o_evt),
      .o_rel_valid    (o_rel_valid),
      .o_rel          (o_rel),
      .i_rel_rsp_valid(i_rel_rsp_valid),
      .i_rel_rsp      (i_rel_rsp),
      .i_commit_valid (i_commit_valid),
      .i_commit       (i_commit),
      .i_isnp_valid   (i_isnp_valid),
      .o_isnp_ready   (o_isnp_ready),
      .i_isnp         (i_isnp),
      .o_iresp_valid  (o_iresp_valid),
      .o_iresp        (o_iresp),
      .o_wcpl_valid   (o_wcpl_valid),
      .i_wcpl_ready   (i_wcpl_ready),
      .o_wcpl         (o_wcpl),
      .o_pdata_valid  (o_pdata_valid),
      .i_pdata_ready  (i_pdata_ready),
      .o_pdata        (o_pdata),
      .o_perf_insnp   (perf_insnp),
      .o_perf_release (perf_release),
      .o_perf_stall   (perf_stall),
      .o_idle         (own_idle)
  );

  bhm_snp #(
      .SLICE (SLICE),
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_snp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (snp_req_valid),
      .o_req_ready   (snp_req_ready),
      .i_req         (snp_req),
      .o_osnp_valid  (o_osnp_valid),
      .i_osnp_ready  (i_osnp_ready),
      .o_osnp        (o_osnp),
      .o_osnp_spec   (osnp_spec),
      .i_spec_room   (spec_room),
      .i_cresp_valid (i_cresp_valid),
      .i_cresp       (i_cresp),
      .i_sdata_valid (i_sdata_valid),
      .i_sdata       (i_sdata),
      .o_rsp_valid   (snp_rsp_valid),
      .o_rsp         (snp_rsp),
      .o_issued_valid(snp_issued_valid),
      .o_issued_trk  (snp_issued_trk),
      .o_qend_valid  (qend_valid),
      .o_qend_trk    (qend_trk),
      .o_qend_late   (qend_late),
      .o_err_valid   (err_valid[1]),
      .i_err_ready   (err_ready[1]),
      .o_err         (err[1]),
      .o_perf_snoop  (perf_snoop),
      .o_perf_cresp  (perf_cresp),
      .o_perf_timeout(perf_timeout),
      .o_idle        (snp_idle)
  );

  bhm_mem #(
      .SLICE (SLICE),
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_mem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_valid    (mrd_valid),
      .o_rd_ready    (mrd_ready),
      .i_rd          (mrd),
      .o_rd_rsp_valid(mrd_rsp_valid),
      .o_rd_rsp      (mrd_rsp),
      .i_osnp_valid  (o_osnp_valid),
      .i_osnp_ready  (i_osnp_ready),
      .i_osnp        (o_osnp),
      .i_osnp_spec   (osnp_spec),
      .o_spec_room   (spec_room),
      .i_wr_valid    (mwr_valid),
      .o_wr_ready    (mwr_ready),
      .i_wr          (mwr),
      .o_wr_hs_valid (mwr_hs_valid),
      .o_wr_hs       (mwr_hs),
      .o_wr_rsp_valid(mwr_rsp_valid),
      .o_wr_rsp      (mwr_rsp),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (o_m_awid),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awlen     (o_m_awlen),
      .o_m_awsize    (o_m_awsize),
      .o_m_awburst   (o_m_awburst),
      .o_m_wvalid    (o_m_wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (o_m_wdata),
      .o_m_wstrb     (o_m_wstrb),
      .o_m_wlast     (o_m_wlast),
      .o_m_wuser     (o_m_wuser),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (o_m_bready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .o_m_arvalid   (o_m_arvalid),
      .i_m_arready   (i_m_arready),
      .o_m_arid      (o_m_arid),
      .o_m_araddr    (o_m_araddr),
      .o_m_arlen     (o_m_arlen),
      .o_m_arsize    (o_m_arsize),
      .o_m_arburst   (o_m_arburst),
      .i_m_rvalid    (i_m_rvalid),
      .o_m_rready    (o_m_rready),
      .i_m_rid       (i_m_rid),
      .i_m_rdata     (i_m_rdata),
      .i_m_rresp     (i_m_rresp),
      .i_m_rlast     (i_m_rlast),
      .i_m_ruser     (i_m_ruser),
      .o_err_valid   (err_valid[2]),
      .i_err_ready   (err_ready[2]),
      .o_err         (err[2]),
      .o_idle        (mem_idle)
  );

  // error events of the units, one at a time
  logic [2:0] err_grant;
  logic [1:0] err_idx;
  logic       err_any;
  logic       err_load;

  bhm_rr_arb #(
      .N(3)
  ) u_err_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (err_valid),
      .i_advance  (err_load),
      .o_grant    (err_grant),
      .o_grant_idx(err_idx),
      .o_valid    (err_any)
  );

  assign err_load  = err_any && (!o_err_valid || i_err_ready);
  assign err_ready = err_load ? err_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else if (err_load) begin
      o_err_valid <= 1'b1;
    end else if (i_err_ready) begin
      o_err_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_load) o_err <= err[err_idx];
  end

  // counter events and idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_perf <= '0;
      o_idle <= 1'b0;
    end else begin
      o_perf.snoop        <= perf_snoop;
      o_perf.cresp        <= perf_cresp;
      o_perf.insnp        <= perf_insnp;
      o_perf.release_done <= perf_release;
      o_perf.stall        <= perf_stall;
      o_perf.refetch      <= perf_refetch;
      o_perf.replay       <= perf_replay;
      o_perf.timeout      <= perf_timeout;
      o_idle              <= trk_idle && own_idle && snp_idle && mem_idle;
    end
  end

`ifndef SYNTHESIS
  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("slice error event changed while stalled");
`endif

endmodule
