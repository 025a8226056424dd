module bhm_trk
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int SLICE = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK,
    localparam int NT = RD_TRK + WR_TRK,
    localparam int IDX_W = $clog2(NT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // request queue heads
    input  logic   [NUM_PORTS-1:0] i_wq_valid,
    input  wline_t [NUM_PORTS-1:0] i_wq,
    output logic   [NUM_PORTS-1:0] o_wq_pop,
    input  logic   [NUM_PORTS-1:0] i_rq_valid,
    input  rline_t [NUM_PORTS-1:0] i_rq,
    output logic   [NUM_PORTS-1:0] o_rq_pop,
    input  seq_t   [NUM_PORTS-1:0] i_heads,

    // snoop unit
    output logic     o_snp_valid,
    input  logic     i_snp_ready,
    output snp_req_t o_snp,
    input  logic     i_snp_rsp_valid,
    // snoop and memory data go to the buffers in bhm_own
    input  snp_rsp_t i_snp_rsp,
    input  logic     i_snp_issued_valid,
    input  trk_idx_t i_snp_issued_trk,
    input  logic     i_qend_valid,
    input  trk_idx_t i_qend_trk,
    input  logic     i_qend_late,

    // memory unit
    output logic     o_mrd_valid,
    input  logic     i_mrd_ready,
    output mrd_req_t o_mrd,
    input  logic     i_mrd_rsp_valid,
    input  mrd_rsp_t i_mrd_rsp,
    input  logic     i_mwr_hs_valid,
    input  mwr_hs_t  i_mwr_hs,

    // read return
    output logic   o_place_valid,
    input  logic   i_place_ready,
    output place_t o_place,
    input  logic   i_pull_valid,
    output logic   o_pull_ready,
    input  pull_t  i_pull,

    // line buffers and ownership
    output logic                     o_wa_valid,
    output wr_alloc_t                o_wa,
    output logic      [  WR_TRK-1:0] o_owned,
    output logic      [  WR_TRK-1:0] o_failed,
    output logic      [  WR_TRK-1:0] o_qdone,
    output logic      [  WR_TRK-1:0] o_yield,
    input  logic      [  WR_TRK-1:0] i_wfree,
    input  logic      [  WR_TRK-1:0] i_wrequeue,
    output logic                     o_rrf_valid,
    input  logic                     i_rrf_ready,
    output mwr_cmd_t                 o_rrf,
    output logic                     o_keep_valid,
    output logic      [RD_TRK_W-1:0] o_keep_r,
    output logic                     o_pd_valid,
    output pd_cmd_t                  o_pd,
    input  logic                     i_pd_credit,
    input  logic                     i_pd_read,
    // the package width, above the index width at reduced tracker counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [RD_TRK_W-1:0] i_pd_read_r,
    /* verilator lint_on UNUSEDSIGNAL */

    // inbound snoop lookups
    input  logic                         i_ilk_valid,
    output logic                         o_ilk_ready,
    input  ilk_req_t                     i_ilk,
    output logic                         o_ilk_rsp_valid,
    output ilk_rsp_t                     o_ilk_rsp,
    input  logic       [INSNP_DEPTH-1:0] i_isnp_busy,
    input  line_addr_t [INSNP_DEPTH-1:0] i_isnp_addr,

    // status
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_perf_refetch,
    output logic     o_perf_replay,
    output logic     o_idle
);

  localparam int RI_W = $clog2(RD_TRK);
  localparam int WI_W = $clog2(WR_TRK);

  // cam
  line_addr_t [     NT-1:0]               keys;
  logic       [     NT-1:0]               req_match;
  logic       [     NT-1:0]               snp_match;
  logic       [     NT-1:0]               cam_clr;

  // admission and request search
  logic                                   s0_new;
  logic                                   s0_new_wr;
  logic       [ PORT_W-1:0]               s0_port;
  logic       [ RD_TRK-1:0]               rj_sel;
  trk_alloc_t                             alloc;
  logic       [  IDX_W-1:0]               alloc_idx;
  line_addr_t                             alloc_addr;
  logic       [   RI_W-1:0]               nf_rd;
  logic       [   WI_W-1:0]               nf_wr;
  logic       [STAMP_W-1:0]               stamp;
  logic                                   s1_valid;
  line_addr_t                             s1_addr;
  logic                                   s2_valid;
  logic       [  IDX_W-1:0]               s2_idx;
  logic       [     NT-1:0]               s2_onehot;
  logic                                   s2_valid_new;
  logic                                   s2_valid_rejoin;
  logic                                   s2_repend;
  logic                                   s2_activate;
  logic                                   s2_defer;
  logic       [     NT-1:0]               waiters_set;
  logic       [     NT-1:0]               joined_set;

  // snoop search and election
  logic       [     NT-1:0]               take_sel;
  logic       [     NT-1:0]               ychk_sel;
  logic       [     NT-1:0]               mark_sel;
  logic       [     NT-1:0]               wake_sel;
  logic                                   p1_valid;
  line_addr_t                             p1_addr;
  logic                                   p1_wake;
  logic       [  IDX_W-1:0]               p1_idx;
  logic                                   p2_insnp;
  logic                                   p2_mark;
  logic       [  IDX_W-1:0]               p2_idx;
  logic       [INSNP_W-1:0]               p2_entry;
  isnp_type_e                             p2_kind;
  logic       [     NT-1:0]               p2_hold;
  logic       [ RD_TRK-1:0]               stale_set;
  logic       [     NT-1:0]               iwait_set;
  logic                                   e_valid;
  logic       [  IDX_W-1:0]               e_holder;
  logic                                   e_win_valid;
  logic       [  IDX_W-1:0]               e_win;
  logic       [     NT-1:0]               e_line;
  logic                                   e_ibusy;

  // issue
  logic       [     NT-1:0]               snp_sel;
  logic                                   snp_fast;
  logic                                   mrd_fast_ok;
  logic       [ RD_TRK-1:0]               mrd_sel;
  logic       [ RD_TRK-1:0]               rrf_sel;
  logic                                   mrd_fast;
  logic       [   RI_W-1:0]               mrd_fast_idx;

  // read return
  logic       [ RD_TRK-1:0]               rrdy_sel;
  logic       [ RD_TRK-1:0]               rrdy_fail;
  logic       [ RD_TRK-1:0]               pull_sel;

  // table state
  logic       [     NT-1:0]               is_free;
  logic       [     NT-1:0]               is_alloc;
  logic       [     NT-1:0]               wait_vec;
  logic       [     NT-1:0]               own_vec;
  logic       [     NT-1:0]               owning_vec;
  logic       [ RD_TRK-1:0]               fetched_vec;
  logic       [ RD_TRK-1:0]               ahead_vec;
  logic       [     NT-1:0]               miss_cls_vec;
  logic       [     NT-1:0]               holdw_vec;
  logic       [     NT-1:0]               first_vec;
  logic       [     NT-1:0]               hold_vec;
  logic       [     NT-1:0]               ahead_rd_vec;
  logic       [     NT-1:0]               tok;
  logic       [     NT-1:0]               hov;
  logic       [     NT-1:0]               iwait;
  logic       [     NT-1:0]               snoop;
  logic       [     NT-1:0]               defer;
  logic       [     NT-1:0]               need_snp;
  logic       [ RD_TRK-1:0]               need_mrd;
  logic       [ RD_TRK-1:0]               need_rrf;
  logic       [     NT-1:0]               elect_pend;
  logic       [     NT-1:0]               mark_pend;
  logic       [     NT-1:0]               ychk_req;
  logic       [     NT-1:0]               wake_req;
  logic       [ RD_TRK-1:0]               rejoin_pend;
  logic       [     NT-1:0][ INSNP_W-1:0] iwait_entry;
  isnp_type_e [     NT-1:0]               iwait_kind;
  logic       [     NT-1:0][ STAMP_W-1:0] stamps;
  timeout_t   [     NT-1:0]               tmo;
  logic       [ WR_TRK-1:0]               full;
  logic                                   rd_free;
  logic                                   rd_back;
  logic                                   direct;
  logic       [   RI_W-1:0]               direct_trk;
  logic       [ PORT_W-1:0]               rd_free_port;
  logic                                   wr_free;
  logic       [ PORT_W-1:0]               wr_free_port;
  logic       [ RD_TRK-1:0]               rrdy_pend;
  logic       [ RD_TRK-1:0]               ready;
  logic       [ RD_TRK-1:0]               memwait;
  logic       [ RD_TRK-1:0]               spec;
  logic       [ RD_TRK-1:0]               stale;
  logic       [ RD_TRK-1:0]               poisoned;
  logic       [ RD_TRK-1:0]               poison_fatal;
  logic                                   mrd_poisoned;
  logic                                   snp_poisoned;
  axi_resp_e  [ RD_TRK-1:0]               resp;
  logic       [ RD_TRK-1:0][  PORT_W-1:0] rd_port;
  logic       [ RD_TRK-1:0][RD_IDX_W-1:0] rd_idx;

  logic adm_busy, srch_busy, tbl_busy, rdret_busy;

  bhm_trk_cam #(
      .N(NT)
  ) u_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (s0_new),
      .i_wr_idx   (alloc_idx),
      .i_wr_addr  (alloc_addr),
      .i_clr      (cam_clr),
      .i_req_valid(s1_valid),
      .i_req_addr (s1_addr),
      .o_req_match(req_match),
      .i_snp_valid(p1_valid),
      .i_snp_addr (p1_addr),
      .o_snp_match(snp_match),
      .o_keys     (keys)
  );

  bhm_trk_adm #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_adm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wq_valid       (i_wq_valid),
      .i_wq             (i_wq),
      .o_wq_pop         (o_wq_pop),
      .i_rq_valid       (i_rq_valid),
      .i_rq             (i_rq),
      .o_rq_pop         (o_rq_pop),
      .i_rejoin_pend    (rejoin_pend),
      .i_free           (is_free),
      .i_alloc          (is_alloc),
      .i_wait           (wait_vec),
      .i_tok            (tok),
      .i_hov            (hov),
      .i_iwait          (iwait),
      .i_keys           (keys),
      .i_rd_free        (rd_free),
      .i_rd_free_port   (rd_free_port),
      .i_rd_back        (rd_back),
      .i_rd_back_trk    (direct_trk),
      .i_wr_free        (wr_free),
      .i_wr_free_port   (wr_free_port),
      .i_p1_wake        (p1_wake),
      .i_p1_idx         (p1_idx),
      .o_s0_new         (s0_new),
      .o_s0_new_wr      (s0_new_wr),
      .o_s0_port        (s0_port),
      .o_rj_sel         (rj_sel),
      .o_alloc          (alloc),
      .o_alloc_idx      (alloc_idx),
      .o_alloc_addr     (alloc_addr),
      .o_nf_rd          (nf_rd),
      .o_nf_wr          (nf_wr),
      .o_stamp          (stamp),
      .o_s1_valid       (s1_valid),
      .o_s1_addr        (s1_addr),
      .i_req_match      (req_match),
      .o_s2_valid       (s2_valid),
      .o_s2_idx         (s2_idx),
      .o_s2_onehot      (s2_onehot),
      .o_s2_valid_new   (s2_valid_new),
      .o_s2_valid_rejoin(s2_valid_rejoin),
      .o_s2_repend      (s2_repend),
      .o_s2_activate    (s2_activate),
      .o_s2_defer       (s2_defer),
      .o_waiters_set    (waiters_set),
      .o_joined_set     (joined_set),
      .o_wa_valid       (o_wa_valid),
      .o_wa             (o_wa),
      .o_busy           (adm_busy)
  );

  bhm_trk_srch #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_srch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ilk_valid    (i_ilk_valid),
      .o_ilk_ready    (o_ilk_ready),
      .i_ilk          (i_ilk),
      .o_ilk_rsp_valid(o_ilk_rsp_valid),
      .o_ilk_rsp      (o_ilk_rsp),
      .i_isnp_busy    (i_isnp_busy),
      .i_isnp_addr    (i_isnp_addr),
      .i_elect_pend   (elect_pend),
      .i_mark_pend    (mark_pend),
      .i_ychk_req     (ychk_req),
      .i_wake_req     (wake_req),
      .i_iwait_entry  (iwait_entry),
      .i_iwait_kind   (iwait_kind),
      .i_keys         (keys),
      .i_stamps       (stamps),
      .i_tok          (tok),
      .i_hov          (hov),
      .i_wait         (wait_vec),
      .i_own          (own_vec),
      .i_owning       (owning_vec),
      .i_fetched      (fetched_vec),
      .i_ahead        (ahead_vec),
      .i_miss_cls     (miss_cls_vec),
      .i_holdw        (holdw_vec),
      .i_first        (first_vec),
      .i_hold         (hold_vec),
      .i_ahead_rd     (ahead_rd_vec),
      .o_p1_valid     (p1_valid),
      .o_p1_addr      (p1_addr),
      .o_p1_wake      (p1_wake),
      .o_p1_idx       (p1_idx),
      .i_snp_match    (snp_match),
      .o_take_sel     (take_sel),
      .o_ychk_sel     (ychk_sel),
      .o_mark_sel     (mark_sel),
      .o_wake_sel     (wake_sel),
      .o_p2_insnp     (p2_insnp),
      .o_p2_mark      (p2_mark),
      .o_p2_idx       (p2_idx),
      .o_p2_entry     (p2_entry),
      .o_p2_kind      (p2_kind),
      .o_p2_hold      (p2_hold),
      .o_stale_set    (stale_set),
      .o_iwait_set    (iwait_set),
      .o_yield        (o_yield),
      .o_e_valid      (e_valid),
      .o_e_holder     (e_holder),
      .o_e_win_valid  (e_win_valid),
      .o_e_win        (e_win),
      .o_e_line       (e_line),
      .o_e_ibusy      (e_ibusy),
      .o_busy         (srch_busy)
  );

  bhm_trk_tbl #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_tbl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_heads           (i_heads),
      .i_s0_new          (s0_new),
      .i_s0_new_wr       (s0_new_wr),
      .i_s0_port         (s0_port),
      .i_rj_sel          (rj_sel),
      .i_alloc           (alloc),
      .i_alloc_idx       (alloc_idx),
      .i_nf_rd           (nf_rd),
      .i_nf_wr           (nf_wr),
      .i_stamp           (stamp),
      .i_s2_valid        (s2_valid),
      .i_s2_idx          (s2_idx),
      .i_s2_onehot       (s2_onehot),
      .i_s2_valid_new    (s2_valid_new),
      .i_s2_valid_rejoin (s2_valid_rejoin),
      .i_s2_repend       (s2_repend),
      .i_s2_activate     (s2_activate),
      .i_s2_defer        (s2_defer),
      .i_waiters_set     (waiters_set),
      .i_joined_set      (joined_set),
      .i_req_match       (req_match),
      .i_take_sel        (take_sel),
      .i_ychk_sel        (ychk_sel),
      .i_mark_sel        (mark_sel),
      .i_wake_sel        (wake_sel),
      .i_p2_insnp        (p2_insnp),
      .i_p2_mark         (p2_mark),
      .i_p2_idx          (p2_idx),
      .i_p2_entry        (p2_entry),
      .i_p2_kind         (p2_kind),
      .i_p2_hold         (p2_hold),
      .i_stale_set       (stale_set),
      .i_iwait_set       (iwait_set),
      .i_e_valid         (e_valid),
      .i_e_holder        (e_holder),
      .i_e_win_valid     (e_win_valid),
      .i_e_win           (e_win),
      .i_e_line          (e_line),
      .i_e_ibusy         (e_ibusy),
      .i_snp_sel         (snp_sel),
      .i_snp_fast        (snp_fast),
      .i_mrd_fast_ok     (mrd_fast_ok),
      .i_mrd_sel         (mrd_sel),
      .i_rrf_sel         (rrf_sel),
      .o_mrd_fast        (mrd_fast),
      .o_mrd_fast_idx    (mrd_fast_idx),
      .i_rrdy_sel        (rrdy_sel),
      .i_rrdy_fail       (rrdy_fail),
      .i_pull_sel        (pull_sel),
      .i_direct          (direct),
      .i_direct_trk      (direct_trk),
      .i_pd_read         (i_pd_read),
      .i_pd_read_r       (RI_W'(i_pd_read_r)),
      .i_snp_rsp_valid   (i_snp_rsp_valid),
      .i_snp_rsp         (i_snp_rsp),
      .i_snp_issued_valid(i_snp_issued_valid),
      .i_snp_issued_trk  (i_snp_issued_trk),
      .i_qend_valid      (i_qend_valid),
      .i_qend_trk        (i_qend_trk),
      .i_qend_late       (i_qend_late),
      .i_mrd_rsp_valid   (i_mrd_rsp_valid),
      .i_mrd_rsp         (i_mrd_rsp),
      .i_mrd_poisoned    (mrd_poisoned),
      .i_snp_poisoned    (snp_poisoned),
      .i_mwr_hs_valid    (i_mwr_hs_valid),
      .i_mwr_hs          (i_mwr_hs),
      .i_wfree           (i_wfree),
      .i_wrequeue        (i_wrequeue),
      .o_owned           (o_owned),
      .o_failed          (o_failed),
      .o_qdone           (o_qdone),
      .o_keep_valid      (o_keep_valid),
      .o_keep_r          (o_keep_r),
      .o_perf_replay     (o_perf_replay),
      .o_cam_clr         (cam_clr),
      .o_is_free         (is_free),
      .o_is_alloc        (is_alloc),
      .o_wait            (wait_vec),
      .o_own             (own_vec),
      .o_owning          (owning_vec),
      .o_fetched         (fetched_vec),
      .o_ahead           (ahead_vec),
      .o_miss_cls        (miss_cls_vec),
      .o_holdw           (holdw_vec),
      .o_first           (first_vec),
      .o_hold            (hold_vec),
      .o_ahead_rd        (ahead_rd_vec),
      .o_tok             (tok),
      .o_hov             (hov),
      .o_iwait           (iwait),
      .o_snoop           (snoop),
      .o_defer           (defer),
      .o_need_snp        (need_snp),
      .o_need_mrd        (need_mrd),
      .o_need_rrf        (need_rrf),
      .o_elect_pend      (elect_pend),
      .o_mark_pend       (mark_pend),
      .o_ychk_req        (ychk_req),
      .o_wake_req        (wake_req),
      .o_rejoin_pend     (rejoin_pend),
      .o_iwait_entry     (iwait_entry),
      .o_iwait_kind      (iwait_kind),
      .o_stamps          (stamps),
      .o_tmo             (tmo),
      .o_full            (full),
      .o_rd_free         (rd_free),
      .o_rd_free_port    (rd_free_port),
      .o_rd_back         (rd_back),
      .o_wr_free         (wr_free),
      .o_wr_free_port    (wr_free_port),
      .o_rrdy_pend       (rrdy_pend),
      .o_ready           (ready),
      .o_memwait         (memwait),
      .o_spec            (spec),
      .o_stale           (stale),
      .o_poisoned        (poisoned),
      .o_poison_fatal    (poison_fatal),
      .o_resp            (resp),
      .o_rd_port         (rd_port),
      .o_rd_idx          (rd_idx),
      .o_busy            (tbl_busy)
  );

  bhm_trk_iss #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_iss (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_need_snp    (need_snp),
      .i_defer       (defer),
      .i_need_mrd    (need_mrd),
      .i_need_rrf    (need_rrf),
      .i_tok         (tok),
      .i_iwait       (iwait),
      .i_snoop       (snoop),
      .i_full        (full),
      .i_tmo         (tmo),
      .i_keys        (keys),
      .i_spec        (spec),
      .i_p2_insnp    (p2_insnp),
      .i_snp_match   (snp_match),
      .i_s2_activate (s2_activate),
      .i_s2_defer    (s2_defer),
      .i_s2_idx      (s2_idx),
      .i_s2_onehot   (s2_onehot),
      .i_mrd_fast    (mrd_fast),
      .i_mrd_fast_idx(mrd_fast_idx),
      .o_snp_sel     (snp_sel),
      .o_snp_fast    (snp_fast),
      .o_mrd_fast_ok (mrd_fast_ok),
      .o_mrd_sel     (mrd_sel),
      .o_rrf_sel     (rrf_sel),
      .o_snp_valid   (o_snp_valid),
      .i_snp_ready   (i_snp_ready),
      .o_snp         (o_snp),
      .o_mrd_valid   (o_mrd_valid),
      .i_mrd_ready   (i_mrd_ready),
      .o_mrd         (o_mrd),
      .o_rrf_valid   (o_rrf_valid),
      .i_rrf_ready   (i_rrf_ready),
      .o_rrf         (o_rrf)
  );

  bhm_trk_rdret #(
      .SLICE (SLICE),
      .RD_TRK(RD_TRK)
  ) u_rdret (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_free         (is_free[RD_TRK-1:0]),
      .i_rrdy_pend    (rrdy_pend),
      .i_ready        (ready),
      .i_memwait      (memwait),
      .i_stale        (stale),
      .i_poisoned     (poisoned),
      .i_poison_fatal (poison_fatal),
      .i_resp         (resp),
      .i_port         (rd_port),
      .i_rd_idx       (rd_idx),
      .i_key          (keys[RD_TRK-1:0]),
      .i_alloc_valid  (s0_new && !s0_new_wr),
      .i_alloc_trk    (nf_rd),
      .i_alloc_bytes  (i_rq[s0_port].bytes),
      .i_mrd_rsp_valid(i_mrd_rsp_valid),
      .i_mrd_rsp      (i_mrd_rsp),
      .i_snp_rsp      (i_snp_rsp),
      .o_mrd_poisoned (mrd_poisoned),
      .o_snp_poisoned (snp_poisoned),
      .o_rrdy_sel     (rrdy_sel),
      .o_rrdy_fail    (rrdy_fail),
      .o_pull_sel     (pull_sel),
      .o_direct       (direct),
      .o_direct_trk   (direct_trk),
      .o_place_valid  (o_place_valid),
      .i_place_ready  (i_place_ready),
      .o_place        (o_place),
      .i_pull_valid   (i_pull_valid),
      .o_pull_ready   (o_pull_ready),
      .i_pull         (i_pull),
      .o_pd_valid     (o_pd_valid),
      .o_pd           (o_pd),
      .i_pd_credit    (i_pd_credit),
      .o_err_valid    (o_err_valid),
      .i_err_ready    (i_err_ready),
      .o_err          (o_err),
      .o_perf_refetch (o_perf_refetch),
      .o_busy         (rdret_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !(adm_busy || srch_busy || tbl_busy || rdret_busy || o_snp_valid || o_mrd_valid ||
                  o_rrf_valid);
    end
  end

endmodule
