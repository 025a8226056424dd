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
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_rsp_t i_snp_rsp,
    input  logic     i_snp_issued_valid,
    input  trk_idx_t i_snp_issued_trk,

    // memory unit
    output logic     o_mrd_valid,
    input  logic     i_mrd_ready,
    output mrd_req_t o_mrd,
    input  logic     i_mrd_rsp_valid,
    input  mrd_rsp_t i_mrd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_mwr_hs_valid,
    input  mwr_hs_t  i_mwr_hs,

    // read return
    output logic  o_rrdy_valid,
    input  logic  i_rrdy_ready,
    output rrdy_t o_rrdy,
    input  logic  i_pull_valid,
    output logic  o_pull_ready,
    input  pull_t i_pull,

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
    input  logic                     i_rbuf_busy,

    // inbound snoop lookups
    input  logic     i_ilk_valid,
    output logic     o_ilk_ready,
    input  ilk_req_t i_ilk,
    output logic     o_ilk_rsp_valid,
    output ilk_rsp_t o_ilk_rsp,

    // status
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_perf_refetch,
    output logic     o_perf_replay,
    output logic     o_idle
);

  localparam int AQ = 2 * NUM_PORTS;
  localparam int RI_W = $clog2(RD_TRK);
  localparam int WI_W = $clog2(WR_TRK);
  localparam int TCNT_W = 8;

  typedef enum logic [1:0] {
    P2_ELECT = 2'd0,
    P2_YCHK  = 2'd1,
    P2_MARK  = 2'd2,
    P2_INSNP = 2'd3
  } p2_op_e;

  function automatic logic is_rd(int i);
    return i < RD_TRK;
  endfunction

  // write tracker number of a table index
  function automatic logic [WI_W-1:0] wi(int i);
    return (i >= RD_TRK) ? WI_W'(i - RD_TRK) : '0;
  endfunction

  // tracker table
  trk_state_e state_r  [NT];
  trk_state_e state_nxt[NT];
  logic [NT-1:0] tok_r, tok_nxt;
  logic [NT-1:0] hov_r, hov_nxt;
  logic [NT-1:0] waiters_r, waiters_nxt;
  logic [NT-1:0] joined_r, joined_nxt;
  logic [NT-1:0] snoop_r, snoop_nxt;
  logic [NT-1:0] need_snp_r, need_snp_nxt;
  logic [NT-1:0] defer_r, defer_nxt;
  logic [NT-1:0] elect_pend_r, elect_pend_nxt;
  logic [NT-1:0] mark_pend_r, mark_pend_nxt;
  logic [NT-1:0] iwait_r, iwait_nxt;
  logic       [ PORT_W-1:0] port_r      [NT];
  logic       [ PORT_W-1:0] port_nxt    [NT];
  logic       [STAMP_W-1:0] stamp_r     [NT];
  logic       [STAMP_W-1:0] stamp_nxt   [NT];
  timeout_t                 tmo_r       [NT];
  timeout_t                 tmo_nxt     [NT];
  logic       [INSNP_W-1:0] iwait_e_r   [NT];
  logic       [INSNP_W-1:0] iwait_e_nxt [NT];
  isnp_type_e               iwait_k_r   [NT];
  isnp_type_e               iwait_k_nxt [NT];
  trk_state_e               iwait_st_r  [NT];
  trk_state_e               iwait_st_nxt[NT];

  // read trackers
  logic [RD_TRK-1:0] spec_r, spec_nxt;
  logic [RD_TRK-1:0] pf_r, pf_nxt;
  logic [RD_TRK-1:0] watch_r, watch_nxt;
  logic [RD_TRK-1:0] stale_r, stale_nxt;
  logic [RD_TRK-1:0] mrd_out_r, mrd_out_nxt;
  logic [RD_TRK-1:0] mdata_r, mdata_nxt;
  logic [RD_TRK-1:0] mod_r, mod_nxt;
  logic [RD_TRK-1:0] rfr_r, rfr_nxt;
  logic [RD_TRK-1:0] qdone_r, qdone_nxt;
  logic [RD_TRK-1:0] poisoned_r, poisoned_nxt;
  logic [RD_TRK-1:0] drain_rejoin_r, drain_rejoin_nxt;
  logic [RD_TRK-1:0] need_mrd_r, need_mrd_nxt;
  logic [RD_TRK-1:0] need_rrf_r, need_rrf_nxt;
  logic [RD_TRK-1:0] rrdy_pend_r, rrdy_pend_nxt;
  logic [RD_TRK-1:0] rejoin_pend_r, rejoin_pend_nxt;
  logic      [RD_IDX_W-1:0] rd_idx_r  [RD_TRK];
  logic      [RD_IDX_W-1:0] rd_idx_nxt[RD_TRK];
  axi_resp_e                resp_r    [RD_TRK];
  axi_resp_e                resp_nxt  [RD_TRK];

  // write trackers
  logic [WR_TRK-1:0] full_r, full_nxt;
  logic [WR_TRK-1:0] rd_seen_r, rd_seen_nxt;
  logic [WR_TRK-1:0] ychk_done_r, ychk_done_nxt;
  logic [   WR_TRK-1:0] is_head_r;
  seq_t                 seq_r     [   WR_TRK];
  seq_t                 seq_nxt   [   WR_TRK];
  seq_t [NUM_PORTS-1:0] heads_r;

  // allocation accounting
  logic [   TCNT_W-1:0] rd_cnt_r  [NUM_PORTS];
  logic [   TCNT_W-1:0] rd_cnt_nxt[NUM_PORTS];
  logic [   TCNT_W-1:0] wr_cnt_r  [NUM_PORTS];
  logic [   TCNT_W-1:0] wr_cnt_nxt[NUM_PORTS];
  logic [NUM_PORTS-1:0] can_rd_r, can_wr_r;
  logic [NUM_PORTS-1:0] can_rd_nxt, can_wr_nxt;
  logic [   RI_W-1:0] nf_rd_r;
  logic [   WI_W-1:0] nf_wr_r;
  logic [STAMP_W-1:0] stamp_ctr_r;
  logic [NUM_PORTS-1:0] rq_pop_r, wq_pop_r;

  // cam
  line_addr_t [   NT-1:0] keys;
  logic       [   NT-1:0] req_match;
  logic       [   NT-1:0] snp_match;
  logic                   cam_wr_valid;
  logic       [IDX_W-1:0] cam_wr_idx;
  line_addr_t             cam_wr_addr;
  logic       [   NT-1:0] cam_clr;

  // request pipeline
  logic s1_v_r, s2_v_r;
  logic s1_new_r, s2_new_r;
  logic [IDX_W-1:0] s1_idx_r, s2_idx_r;
  line_addr_t s1_addr_r;

  // snoop search pipeline
  logic p1_v_r, p2_v_r;
  p2_op_e p1_op_r, p2_op_r;
  logic [IDX_W-1:0] p1_idx_r, p2_idx_r;
  logic [INSNP_W-1:0] p1_entry_r, p2_entry_r;
  isnp_type_e p1_kind_r, p2_kind_r;
  line_addr_t                          p1_addr_r;
  logic                                p2_toggle_r;
  logic                                p1_wake_r;

  // election
  logic                                e_in_v_r;
  logic       [IDX_W-1:0]              e_in_h_r;
  logic       [   NT-1:0]              e_in_cand_r;
  logic       [   NT-1:0]              e_in_line_r;
  logic       [   NT-1:0]              e_out_line;
  logic       [   NT-1:0]              e_in_first_r;
  logic       [   NT-1:0][STAMP_W-1:0] stamps;
  logic                                e_out_v;
  logic       [IDX_W-1:0]              e_out_h;
  logic                                e_out_win_v;
  logic       [IDX_W-1:0]              e_out_win;

  // inbound lookup queue
  logic ilk_empty, ilk_full, ilk_pop, ilk_q_empty;
  ilk_req_t ilk_head, ilk_q_head;

  // read return
  logic [1:0] pd_cred_r;
  logic       pull_ready_r;

  // error queue
  logic err_push, err_full, err_empty;
  err_evt_t err_in;

  // per-cycle vectors
  logic [NT-1:0] wait_vec, own_vec, fetched_vec, miss_cls_vec, holdw_vec, first_vec;
  logic [NT-1:0] waiters_set, joined_set, iwait_set;
  logic [NT-1:0] ychk_req, p2_req;
  logic [NT-1:0] owning_vec;
  logic [RD_TRK-1:0] stale_set;
  logic [WR_TRK-1:0] owned_nxt, failed_nxt, qdone_pulse_nxt, yield_nxt;

  // pickers; the one-hot grants are not needed where the index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AQ-1:0] arb_req, arb_grant;
  logic [$clog2(AQ)-1:0] arb_idx;
  logic                  arb_valid;
  logic [    RD_TRK-1:0] rj_grant;
  logic [      RI_W-1:0] rj_idx_w;
  logic                  rj_valid;
  logic [        NT-1:0] p2_grant;
  logic [     IDX_W-1:0] p2_pick;
  logic                  p2_pick_v;
  logic [        NT-1:0] yc_grant;
  logic [IDX_W-1:0] yc_pick, p2_hi;
  logic yc_pick_v, p2_hi_v;
  logic [    NT-1:0] mk_grant;
  logic [ IDX_W-1:0] mk_pick;
  logic              mk_pick_v;
  logic [    NT-1:0] sn_grant;
  logic [ IDX_W-1:0] sn_pick;
  logic              sn_pick_v;
  logic [RD_TRK-1:0] mr_grant;
  logic [  RI_W-1:0] mr_pick;
  logic              mr_pick_v;
  logic [RD_TRK-1:0] rf_grant;
  logic [  RI_W-1:0] rf_pick;
  logic              rf_pick_v;
  logic [RD_TRK-1:0] ry_grant;
  logic [  RI_W-1:0] ry_pick;
  logic              ry_pick_v;
  logic [NT-1:0] wk_req, wk_grant;
  logic [IDX_W-1:0] wk_pick;
  logic             wk_pick_v;
  logic [RD_TRK-1:0] fr_req, fr_grant;
  logic [RI_W-1:0] fr_pick;
  logic            fr_pick_v;
  logic [WR_TRK-1:0] fw_req, fw_grant;
  logic [WI_W-1:0] fw_pick;
  logic            fw_pick_v;
  /* verilator lint_on UNUSEDSIGNAL */

  // per-cycle decisions
  logic s0_rejoin, s0_new, s0_new_wr;
  logic [PORT_W-1:0] s0_port;
  logic p0_take_vec, p0_take_ilk, p0_take_wake, p0_take_mark;
  logic snp_hold;
  logic snp_load, mrd_load, rrf_load, rrdy_load, pull_take;
  logic snp_fast, snp_go, mrd_fast_ok, mrd_fast, mrd_go;
  logic [IDX_W-1:0] snp_sel;
  logic [RI_W-1:0] mrd_fast_idx, mrd_sel;
  logic      [ RI_W-1:0] pull_r;
  logic                  pull_refetch;
  axi_resp_e             rrdy_resp;
  logic                  rrdy_poison;
  logic                  ilk_rsp_v_nxt;
  ilk_rsp_t              ilk_rsp_nxt;

  // stage two results
  logic      [   NT-1:0] s2_hold;
  logic      [   NT-1:0] s2_onehot;
  logic      [   NT-1:0] p2_hold;
  logic      [   NT-1:0] p2_onehot_idx;
  logic                  s2_valid_new;
  logic                  s2_valid_rejoin;
  logic                  s2_activate;
  logic                  s2_defer;
  logic                  s2_repend;
  logic      [IDX_W-1:0] p2_hold_idx;
  ilk_res_e              p2_res;


  // cam and election
  bhm_trk_cam #(
      .N(NT)
  ) u_cam (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_valid (cam_wr_valid),
      .i_wr_idx   (cam_wr_idx),
      .i_wr_addr  (cam_wr_addr),
      .i_clr      (cam_clr),
      .i_req_valid(s1_v_r),
      .i_req_addr (s1_addr_r),
      .o_req_match(req_match),
      .i_snp_valid(p1_v_r),
      .i_snp_addr (p1_addr_r),
      .o_snp_match(snp_match),
      .o_keys     (keys)
  );

  always_comb begin
    for (int i = 0; i < NT; i++) begin
      stamps[i] = stamp_r[i];
    end
  end

  bhm_trk_elect #(
      .N(NT)
  ) u_elect (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (e_in_v_r),
      .i_holder   (e_in_h_r),
      .i_cand     (e_in_cand_r),
      .i_first    (e_in_first_r),
      .i_stamp    (stamps),
      .i_line     (e_in_line_r),
      .o_valid    (e_out_v),
      .o_holder   (e_out_h),
      .o_win_valid(e_out_win_v),
      .o_win      (e_out_win),
      .o_line     (e_out_line)
  );

  // inbound lookup input queue
  bhm_fifo #(
      .WIDTH($bits(ilk_req_t)),
      .DEPTH(2)
  ) u_ilk_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ilk_valid && o_ilk_ready && !(ilk_q_empty && p0_take_ilk)),
      .i_data (i_ilk),
      .o_full (ilk_full),
      .i_pop  (ilk_pop),
      .o_data (ilk_q_head),
      .o_empty(ilk_q_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_ilk_ready = !ilk_full;

  // an empty queue is passed by
  assign ilk_empty = ilk_q_empty && !i_ilk_valid;
  assign ilk_head = ilk_q_empty ? i_ilk : ilk_q_head;

  // state class vectors
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      wait_vec[i]     = state_r[i] == TS_WAIT;
      own_vec[i]      = state_r[i] == TS_OWN;
      fetched_vec[i]  = 1'b0;
      miss_cls_vec[i] = 1'b0;
      holdw_vec[i]    = 1'b0;
      owning_vec[i]   = state_r[i] == TS_OWNING;
      first_vec[i]    = 1'b1;
      if (is_rd(i)) begin
        fetched_vec[i] = state_r[i] == TS_SNOOP || state_r[i] == TS_MEMWAIT ||
                         state_r[i] == TS_REFRESH || state_r[i] == TS_READY;
        fetched_vec[i] = fetched_vec[i] && watch_r[i];
        miss_cls_vec[i] = state_r[i] == TS_ISSUE || state_r[i] == TS_MEMWAIT ||
                          state_r[i] == TS_READY || state_r[i] == TS_DRAIN ||
                          state_r[i] == TS_DONE;
      end else begin
        miss_cls_vec[i] = state_r[i] == TS_ISSUE || state_r[i] == TS_DONE ||
                          (state_r[i] == TS_OWN && !snoop_r[i]);
        holdw_vec[i] = (state_r[i] == TS_OWN && snoop_r[i]) || state_r[i] == TS_OWNING;
        first_vec[i] = is_head_r[wi(i)];
      end
    end
  end

  // queue head arbitration
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      arb_req[p]           = i_rq_valid[p] && can_rd_r[p] && !rq_pop_r[p];
      arb_req[NUM_PORTS+p] = i_wq_valid[p] && can_wr_r[p] && !wq_pop_r[p];
    end
  end

  bhm_rr_arb #(
      .N(AQ)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (s0_new),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx),
      .o_valid    (arb_valid)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_rejoin_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rejoin_pend_r),
      .i_advance  (s0_rejoin),
      .o_grant    (rj_grant),
      .o_grant_idx(rj_idx_w),
      .o_valid    (rj_valid)
  );

  assign s0_rejoin = rj_valid;
  assign s0_new    = !rj_valid && arb_valid;
  assign s0_new_wr = arb_idx >= $clog2(AQ)'(NUM_PORTS);
  assign s0_port   = PORT_W'(arb_idx);

  // snoop search port requests
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      ychk_req[i] = 1'b0;
      if (!is_rd(i)) begin
        ychk_req[i] = wait_vec[i] && !tok_r[i] && is_head_r[wi(i)] && !ychk_done_r[wi(i)];
      end
    end
    p2_req = elect_pend_r;
  end

  bhm_rr_arb #(
      .N(NT)
  ) u_p2_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (p2_req),
      .i_advance  (p0_take_vec && p2_hi_v),
      .o_grant    (p2_grant),
      .o_grant_idx(p2_hi),
      .o_valid    (p2_hi_v)
  );

  // yield checks take the port only when no election or mark waits
  bhm_rr_arb #(
      .N(NT)
  ) u_ychk_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ychk_req),
      .i_advance  (p0_take_vec && !p2_hi_v),
      .o_grant    (yc_grant),
      .o_grant_idx(yc_pick),
      .o_valid    (yc_pick_v)
  );

  // ownership marks hold back an OWNED report, so they go first
  bhm_rr_arb #(
      .N(NT)
  ) u_mark_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (mark_pend_r),
      .i_advance  (p0_take_mark),
      .o_grant    (mk_grant),
      .o_grant_idx(mk_pick),
      .o_valid    (mk_pick_v)
  );

  assign p2_pick_v = p2_hi_v || yc_pick_v;
  assign p2_pick   = p2_hi_v ? p2_hi : yc_pick;

  always_comb begin
    // a woken inbound snoop looks its line up again at once, ahead of the other requests, so
    // it is answered before the line's next fetch can start
    p0_take_mark = mk_pick_v;
    p0_take_wake = wk_pick_v && !mk_pick_v;
    p0_take_vec  = 1'b0;
    p0_take_ilk  = 1'b0;
    if (!wk_pick_v && !mk_pick_v) begin
      if (p2_pick_v && !ilk_empty) begin
        p0_take_vec = !p2_toggle_r;
        p0_take_ilk = p2_toggle_r;
      end else begin
        p0_take_vec = p2_pick_v;
        p0_take_ilk = !ilk_empty;
      end
    end
  end

  assign ilk_pop = p0_take_ilk && !ilk_q_empty;

  // issue pickers
  bhm_rr_arb #(
      .N(NT)
  ) u_snp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (need_snp_r & ~defer_r),
      .i_advance  (snp_load),
      .o_grant    (sn_grant),
      .o_grant_idx(sn_pick),
      .o_valid    (sn_pick_v)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_mrd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (need_mrd_r),
      .i_advance  (mrd_load),
      .o_grant    (mr_grant),
      .o_grant_idx(mr_pick),
      .o_valid    (mr_pick_v)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_rrf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (need_rrf_r),
      .i_advance  (rrf_load),
      .o_grant    (rf_grant),
      .o_grant_idx(rf_pick),
      .o_valid    (rf_pick_v)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_rrdy_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rrdy_pend_r),
      .i_advance  (rrdy_load),
      .o_grant    (ry_grant),
      .o_grant_idx(ry_pick),
      .o_valid    (ry_pick_v)
  );

  // inbound waits end when the holder changes state or gives up the line
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      wk_req[i] = iwait_r[i] && (state_r[i] != iwait_st_r[i] || !tok_r[i]);
    end
  end

  bhm_rr_arb #(
      .N(NT)
  ) u_wake_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wk_req),
      .i_advance  (p0_take_wake),
      .o_grant    (wk_grant),
      .o_grant_idx(wk_pick),
      .o_valid    (wk_pick_v)
  );

  // one read and one write tracker return to the pool per cycle
  always_comb begin
    for (int i = 0; i < RD_TRK; i++) begin
      fr_req[i] = state_r[i] == TS_DONE && !tok_r[i] && !iwait_r[i];
    end
    for (int w = 0; w < WR_TRK; w++) begin
      fw_req[w] = state_r[RD_TRK+w] == TS_DONE && !tok_r[RD_TRK+w] && !iwait_r[RD_TRK+w];
    end
  end

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_free_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fr_req),
      .i_advance  (1'b1),
      .o_grant    (fr_grant),
      .o_grant_idx(fr_pick),
      .o_valid    (fr_pick_v)
  );

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_free_wr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fw_req),
      .i_advance  (1'b1),
      .o_grant    (fw_grant),
      .o_grant_idx(fw_pick),
      .o_valid    (fw_pick_v)
  );

  // output register loads
  // a snoop answered MISS in this cycle because its line's snoop has not gone out yet must not
  // go out in the same cycle as that answer
  assign snp_hold = p2_v_r && p2_op_r == P2_INSNP && snp_match[sn_pick] && tok_r[sn_pick];
  assign snp_load = sn_pick_v && (!o_snp_valid || i_snp_ready) && !snp_hold;
  assign mrd_load = mr_pick_v && (!o_mrd_valid || i_mrd_ready);

  // an idle slice hands a new request straight to the output register, one cycle earlier
  assign snp_fast = s2_activate && snoop_r[s2_idx_r] && !s2_defer && !sn_pick_v &&
                    (!o_snp_valid || i_snp_ready) &&
                    !(p2_v_r && p2_op_r == P2_INSNP && snp_match[s2_idx_r]);
  assign snp_go = snp_load || snp_fast;
  assign snp_sel = snp_fast ? s2_idx_r : sn_pick;
  assign mrd_fast_ok = !mr_pick_v && (!o_mrd_valid || i_mrd_ready);
  assign mrd_go = mrd_load || mrd_fast;
  assign mrd_sel = mrd_fast ? mrd_fast_idx : mr_pick;
  assign rrf_load = rf_pick_v && (!o_rrf_valid || i_rrf_ready);
  assign pull_take = i_pull_valid && o_pull_ready;
  assign pull_r = RI_W'(i_pull.trk);

  always_comb begin
    rrdy_resp   = resp_r[ry_pick];
    rrdy_poison = poisoned_r[ry_pick] && resp_r[ry_pick] == RESP_OKAY;
    if (rrdy_poison && pf_r[ry_pick]) rrdy_resp = RESP_SLVERR;
  end

  assign rrdy_load = ry_pick_v && (!o_rrdy_valid || i_rrdy_ready) && !(rrdy_poison && err_full);
  assign err_push = rrdy_load && rrdy_poison;
  assign pull_refetch = stale_r[pull_r];

  always_comb begin
    err_in       = '0;
    err_in.code  = ERR_RPOISON;
    err_in.fatal = pf_r[ry_pick];
    err_in.src   = ESRC_SLICE;
    err_in.unit  = 2'(SLICE);
    err_in.addr  = {keys[ry_pick], LINE_OFFSET_W'(0)};
  end

  bhm_fifo #(
      .WIDTH($bits(err_evt_t)),
      .DEPTH(4)
  ) u_err_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (err_push),
      .i_data (err_in),
      .o_full (err_full),
      .i_pop  (o_err_valid && i_err_ready),
      .o_data (o_err),
      .o_empty(err_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_err_valid = !err_empty;

  // stage two of both search ports
  always_comb begin
    s2_onehot           = '0;
    s2_onehot[s2_idx_r] = 1'b1;
    s2_hold             = req_match & tok_r & ~s2_onehot;
    s2_valid_new        = s2_v_r && s2_new_r && state_r[s2_idx_r] == TS_ALLOC;
    s2_valid_rejoin     = s2_v_r && !s2_new_r && state_r[s2_idx_r] == TS_WAIT && !tok_r[s2_idx_r];
    s2_repend           = s2_v_r && !s2_new_r && state_r[s2_idx_r] == TS_WAIT && tok_r[s2_idx_r];
    s2_activate         = (s2_valid_new || s2_valid_rejoin) && s2_hold == '0;
    waiters_set         = '0;
    joined_set          = '0;
    if (s2_valid_new || s2_valid_rejoin) begin
      waiters_set = s2_hold;
      joined_set  = s2_hold & hov_r;
    end

    // an inbound snoop woken on this line has not looked it up again yet
    s2_defer = (req_match & iwait_r) != '0 || (p1_v_r && p1_wake_r && req_match[p1_idx_r]);

    p2_hold = snp_match & tok_r;
    p2_onehot_idx = '0;
    p2_onehot_idx[p2_idx_r] = 1'b1;
    p2_hold_idx = '0;
    for (int i = 0; i < NT; i++) begin
      if (p2_hold[i]) begin
        p2_hold_idx |= IDX_W'(i);
      end
    end
    if (p2_hold == '0) begin
      p2_res = ILK_MISS;
    end else if ((p2_hold & miss_cls_vec) != '0) begin
      p2_res = ILK_MISS;
    end else if ((p2_hold & holdw_vec) != '0) begin
      p2_res = ILK_HOLD;
    end else begin
      p2_res = ILK_WAIT;
    end

    stale_set = '0;
    iwait_set = '0;
    yield_nxt = '0;
    if (p2_v_r && p2_op_r == P2_MARK && state_r[p2_idx_r] == TS_OWNING) begin
      stale_set = snp_match[RD_TRK-1:0] & fetched_vec[RD_TRK-1:0];
    end
    if (p2_v_r && p2_op_r == P2_INSNP) begin
      if (p2_kind_r == ISNP_INVALIDATE) stale_set = snp_match[RD_TRK-1:0] & fetched_vec[RD_TRK-1:0];
      if (p2_res == ILK_WAIT) iwait_set = p2_hold;
    end
    if (p2_v_r && p2_op_r == P2_YCHK) begin
      for (int w = 0; w < WR_TRK; w++) begin
        yield_nxt[w] = p2_hold[RD_TRK+w] && own_vec[RD_TRK+w] && !hov_r[RD_TRK+w] &&
                       !p2_onehot_idx[RD_TRK+w];
      end
    end

    ilk_rsp_v_nxt      = p2_v_r && p2_op_r == P2_INSNP;
    ilk_rsp_nxt.entry  = p2_entry_r;
    ilk_rsp_nxt.res    = p2_res;
    ilk_rsp_nxt.owning = (p2_hold & owning_vec) != '0;
    ilk_rsp_nxt.w      = WR_TRK_W'(p2_hold_idx - IDX_W'(RD_TRK));
  end

  // election result
  logic             e_apply_ok;
  logic [IDX_W-1:0] e_h;
  logic [IDX_W-1:0] e_w;
  assign e_h = e_out_h;
  assign e_w = e_out_win;
  assign e_apply_ok = e_out_v && e_out_win_v && state_r[e_w] == TS_WAIT && (!tok_r[e_w] || e_w == e_h);

  // tracker table update
  always_comb begin
    logic activate;
    logic handover;
    trk_state_e ho_state;

    state_nxt    = state_r;
    tok_nxt      = tok_r;
    hov_nxt      = hov_r;
    waiters_nxt  = waiters_r;
    joined_nxt   = joined_r;
    snoop_nxt    = snoop_r;
    need_snp_nxt = need_snp_r;
    defer_nxt    = defer_r;
    // a line handed over while an inbound snoop waits on it keeps its next snoop back until
    // that snoop has looked the line up again, so it is answered MISS rather than waiting
    if (p2_v_r && p2_op_r == P2_INSNP) defer_nxt = defer_r & ~p2_hold;
    elect_pend_nxt   = elect_pend_r;
    mark_pend_nxt    = mark_pend_r;
    iwait_nxt        = iwait_r;
    port_nxt         = port_r;
    stamp_nxt        = stamp_r;
    tmo_nxt          = tmo_r;
    iwait_e_nxt      = iwait_e_r;
    iwait_k_nxt      = iwait_k_r;
    iwait_st_nxt     = iwait_st_r;
    spec_nxt         = spec_r;
    pf_nxt           = pf_r;
    watch_nxt        = watch_r;
    stale_nxt        = stale_r | stale_set;
    mrd_out_nxt      = mrd_out_r;
    mdata_nxt        = mdata_r;
    mod_nxt          = mod_r;
    rfr_nxt          = rfr_r;
    qdone_nxt        = qdone_r;
    poisoned_nxt     = poisoned_r;
    drain_rejoin_nxt = drain_rejoin_r;
    need_mrd_nxt     = need_mrd_r;
    need_rrf_nxt     = need_rrf_r;
    rrdy_pend_nxt    = rrdy_pend_r;
    rejoin_pend_nxt  = rejoin_pend_r;
    rd_idx_nxt       = rd_idx_r;
    resp_nxt         = resp_r;
    full_nxt         = full_r;
    rd_seen_nxt      = rd_seen_r;
    ychk_done_nxt    = ychk_done_r & is_head_r;
    seq_nxt          = seq_r;
    owned_nxt        = '0;
    mrd_fast         = 1'b0;
    mrd_fast_idx     = '0;
    activate         = 1'b0;
    handover         = 1'b0;
    ho_state         = TS_FREE;
    failed_nxt       = '0;
    qdone_pulse_nxt  = '0;
    cam_clr          = '0;

    // allocation from a queue head
    if (s0_new) begin
      if (s0_new_wr) begin
        state_nxt[cam_wr_idx]  = TS_ALLOC;
        port_nxt[cam_wr_idx]   = s0_port;
        stamp_nxt[cam_wr_idx]  = stamp_ctr_r;
        snoop_nxt[cam_wr_idx]  = i_wq[s0_port].snoop;
        tmo_nxt[cam_wr_idx]    = i_wq[s0_port].timeout;
        seq_nxt[nf_wr_r]       = i_wq[s0_port].seq;
        full_nxt[nf_wr_r]      = &i_wq[s0_port].strb;
        rd_seen_nxt[nf_wr_r]   = 1'b0;
        ychk_done_nxt[nf_wr_r] = 1'b0;
      end else begin
        state_nxt[cam_wr_idx] = TS_ALLOC;
        port_nxt[cam_wr_idx]  = s0_port;
        stamp_nxt[cam_wr_idx] = stamp_ctr_r;
        snoop_nxt[cam_wr_idx] = i_rq[s0_port].snoop;
        tmo_nxt[cam_wr_idx]   = i_rq[s0_port].timeout;
        rd_idx_nxt[nf_rd_r]   = i_rq[s0_port].rd_idx;
        spec_nxt[nf_rd_r]     = i_rq[s0_port].spec;
        pf_nxt[nf_rd_r]       = i_rq[s0_port].poison_fatal;
        stale_nxt[nf_rd_r]    = i_rq[s0_port].stale;
        watch_nxt[nf_rd_r]    = 1'b1;
      end
    end

    for (int i = 0; i < NT; i++) begin
      activate = 1'b0;
      handover = 1'b0;
      ho_state = state_nxt[i];

      // stage two of the request port
      if (s2_v_r && s2_idx_r == IDX_W'(i)) begin
        if (s2_valid_new || s2_valid_rejoin) begin
          if (s2_activate) begin
            activate = 1'b1;
            waiters_nxt[i] = (req_match & wait_vec & ~s2_onehot) != '0;
            joined_nxt[i] = 1'b0;
            defer_nxt[i] = s2_defer && snoop_nxt[i];
          end else begin
            state_nxt[i] = TS_WAIT;
          end
          // a write that takes the line notes whether fetched reads of it must be marked
          if (!is_rd(i) && s2_valid_new) begin
            rd_seen_nxt[wi(i)] = (req_match & fetched_vec) != '0;
          end
        end
        if (s2_repend) rejoin_pend_nxt[i] = 1'b1;
      end
      if (waiters_set[i]) waiters_nxt[i] = 1'b1;
      if (joined_set[i]) joined_nxt[i] = 1'b1;

      // ownership marks done
      if (p2_v_r && p2_op_r == P2_MARK && p2_idx_r == IDX_W'(i) && state_r[i] == TS_OWNING) begin
        state_nxt[i] = TS_OWN;
        owned_nxt[wi(i)] = 1'b1;
      end

      // inbound snoop waits on this holder
      if (iwait_set[i]) begin
        iwait_nxt[i]    = 1'b1;
        iwait_e_nxt[i]  = p2_entry_r;
        iwait_k_nxt[i]  = p2_kind_r;
        iwait_st_nxt[i] = state_r[i];
      end
      if (p0_take_wake && wk_pick == IDX_W'(i)) iwait_nxt[i] = 1'b0;

      if (is_rd(i)) begin
        // memory read data
        if (i_mrd_rsp_valid && i_mrd_rsp.trk == trk_idx_t'(i)) begin
          mrd_out_nxt[i] = 1'b0;
          if (state_r[i] == TS_SNOOP && !mod_r[i]) begin
            mdata_nxt[i]    = 1'b1;
            resp_nxt[i]     = i_mrd_rsp.resp;
            poisoned_nxt[i] = i_mrd_rsp.poison != '0;
          end else if (state_r[i] == TS_MEMWAIT) begin
            mdata_nxt[i]    = 1'b1;
            resp_nxt[i]     = i_mrd_rsp.resp;
            poisoned_nxt[i] = i_mrd_rsp.poison != '0;
            handover        = 1'b1;
            ho_state        = TS_READY;
          end else if (state_r[i] == TS_DRAIN) begin
            if (drain_rejoin_r[i]) begin
              state_nxt[i]       = TS_WAIT;
              rejoin_pend_nxt[i] = 1'b1;
            end else begin
              state_nxt[i] = TS_DONE;
            end
          end
        end

        // speculative memory read once the snoop has been handed over
        if (i_snp_issued_valid && i_snp_issued_trk == trk_idx_t'(i)) begin
          if (spec_r[i] && state_r[i] == TS_SNOOP) begin
            mrd_out_nxt[i] = 1'b1;
            if (mrd_fast_ok) begin
              mrd_fast     = 1'b1;
              mrd_fast_idx = RI_W'(i);
            end else begin
              need_mrd_nxt[i] = 1'b1;
            end
          end
        end

        // snoop results
        if (i_snp_rsp_valid && i_snp_rsp.trk == trk_idx_t'(i)) begin
          unique case (i_snp_rsp.kind)
            SRES_MISS, SRES_CLEAN: begin
              if (mdata_nxt[i]) begin
                handover = 1'b1;
                ho_state = TS_READY;
              end else begin
                state_nxt[i] = TS_MEMWAIT;
                if (!mrd_out_nxt[i]) begin
                  mrd_out_nxt[i] = 1'b1;
                  // the direct slot goes to an issue report of the same cycle
                  if (mrd_fast_ok && !i_snp_issued_valid) begin
                    mrd_fast     = 1'b1;
                    mrd_fast_idx = RI_W'(i);
                  end else begin
                    need_mrd_nxt[i] = 1'b1;
                  end
                end
              end
            end
            SRES_MODIFIED: begin
              mod_nxt[i]      = 1'b1;
              mdata_nxt[i]    = 1'b0;
              resp_nxt[i]     = RESP_OKAY;
              poisoned_nxt[i] = i_snp_rsp.poison != '0;
              state_nxt[i]    = TS_REFRESH;
              need_rrf_nxt[i] = 1'b1;
            end
            SRES_TIMEOUT: begin
              resp_nxt[i]      = RESP_SLVERR;
              poisoned_nxt[i]  = 1'b0;
              rrdy_pend_nxt[i] = 1'b1;
              state_nxt[i]     = TS_QUAR;
            end
            SRES_LATE_MOD: begin
              rfr_nxt[i]      = 1'b1;
              need_rrf_nxt[i] = 1'b1;
            end
            SRES_QUAR_DONE: begin
              qdone_nxt[i] = 1'b1;
            end
            default: ;
          endcase
        end

        // refresh write ordered at the home node
        if (i_mwr_hs_valid && i_mwr_hs.kind == MWR_REFRESH && i_mwr_hs.trk == trk_idx_t'(i)) begin
          if (state_r[i] == TS_REFRESH) begin
            handover = 1'b1;
            ho_state = TS_READY;
          end else begin
            rfr_nxt[i] = 1'b0;
          end
        end

        // quarantine ends
        if (state_nxt[i] == TS_QUAR && qdone_nxt[i] && !mrd_out_nxt[i] && !rfr_nxt[i] &&
            !rrdy_pend_nxt[i] && !handover) begin
          handover = 1'b1;
          ho_state = TS_DONE;
        end

        if (handover && ho_state == TS_READY) rrdy_pend_nxt[i] = 1'b1;

        // ready notification sent
        if (rrdy_load && ry_pick == RI_W'(i)) begin
          rrdy_pend_nxt[i] = 1'b0;
          if (state_r[i] == TS_READY && rrdy_resp != RESP_OKAY) begin
            if (mrd_out_nxt[i]) begin
              state_nxt[i]        = TS_DRAIN;
              drain_rejoin_nxt[i] = 1'b0;
            end else begin
              state_nxt[i] = TS_DONE;
            end
          end
        end

        // pull, atomic with the invalidation watch
        if (pull_take && pull_r == RI_W'(i)) begin
          if (stale_r[i]) begin
            watch_nxt[i] = 1'b0;
            stale_nxt[i] = 1'b0;
            if (mrd_out_nxt[i]) begin
              state_nxt[i]        = TS_DRAIN;
              drain_rejoin_nxt[i] = 1'b1;
            end else begin
              state_nxt[i]       = TS_WAIT;
              rejoin_pend_nxt[i] = 1'b1;
            end
          end else begin
            if (mrd_out_nxt[i]) begin
              state_nxt[i]        = TS_DRAIN;
              drain_rejoin_nxt[i] = 1'b0;
            end else begin
              state_nxt[i] = TS_DONE;
            end
          end
        end

        if (s0_rejoin && rj_idx_w == RI_W'(i)) rejoin_pend_nxt[i] = 1'b0;
        if (mrd_load && mr_pick == RI_W'(i)) need_mrd_nxt[i] = 1'b0;
        if (rrf_load && rf_pick == RI_W'(i)) need_rrf_nxt[i] = 1'b0;
      end else begin
        // write trackers
        if (i_snp_rsp_valid && i_snp_rsp.trk == trk_idx_t'(i)) begin
          unique case (i_snp_rsp.kind)
            SRES_MISS, SRES_MODIFIED: begin
              if (state_r[i] == TS_SNOOP) begin
                if (rd_seen_r[wi(i)]) begin
                  state_nxt[i]     = TS_OWNING;
                  mark_pend_nxt[i] = 1'b1;
                end else begin
                  state_nxt[i]     = TS_OWN;
                  owned_nxt[wi(i)] = 1'b1;
                end
              end
            end
            SRES_CLEAN: begin
              state_nxt[i]           = TS_FAILW;
              failed_nxt[wi(i)]      = 1'b1;
              qdone_pulse_nxt[wi(i)] = 1'b1;
            end
            SRES_TIMEOUT: begin
              state_nxt[i]      = TS_QUAR;
              failed_nxt[wi(i)] = 1'b1;
            end
            SRES_QUAR_DONE: begin
              state_nxt[i]           = TS_FAILW;
              qdone_pulse_nxt[wi(i)] = 1'b1;
            end
            default: ;
          endcase
        end

        if (i_wfree[wi(i)]) begin
          handover = 1'b1;
          ho_state = TS_DONE;
        end
        if (i_wrequeue[wi(i)]) begin
          handover = 1'b1;
          ho_state = TS_WAIT;
          ychk_done_nxt[wi(i)] = 1'b0;
        end
      end

      // snoop handed to the snoop unit
      if (snp_load && sn_pick == IDX_W'(i)) begin
        need_snp_nxt[i] = 1'b0;
        state_nxt[i]    = TS_SNOOP;
      end

      // election result
      if (e_out_v && e_h == IDX_W'(i)) begin
        if (e_apply_ok) begin
          hov_nxt[i] = 1'b0;
          if (e_w != IDX_W'(i)) tok_nxt[i] = 1'b0;
        end else if (joined_r[i] || joined_set[i]) begin
          joined_nxt[i]     = 1'b0;
          elect_pend_nxt[i] = 1'b1;
        end else begin
          hov_nxt[i] = 1'b0;
          tok_nxt[i] = 1'b0;
        end
      end
      if (e_apply_ok && e_w == IDX_W'(i)) begin
        activate       = 1'b1;
        waiters_nxt[i] = 1'b1;
        if (!is_rd(i)) rd_seen_nxt[wi(i)] = (e_out_line & fetched_vec) != '0;
        defer_nxt[i] = iwait_r[e_h] || iwait_set[e_h];
      end

      if (p0_take_vec && p2_pick == IDX_W'(i)) begin
        elect_pend_nxt[i] = 1'b0;
        if (!is_rd(i) && !elect_pend_r[i]) ychk_done_nxt[wi(i)] = 1'b1;
      end
      if (p0_take_mark && mk_pick == IDX_W'(i)) mark_pend_nxt[i] = 1'b0;

      // the holder leaves the line to its waiters
      if (handover) begin
        state_nxt[i] = ho_state;
        if (tok_r[i]) begin
          if (waiters_r[i] || waiters_set[i]) begin
            hov_nxt[i]        = 1'b1;
            elect_pend_nxt[i] = 1'b1;
          end else if (ho_state == TS_WAIT) begin
            activate = 1'b1;
          end else begin
            tok_nxt[i] = 1'b0;
          end
        end
      end

      // the line's active tracker starts its fetch or snoop
      if (activate) begin
        tok_nxt[i] = 1'b1;
        if (is_rd(i)) begin
          mdata_nxt[i]    = 1'b0;
          mod_nxt[i]      = 1'b0;
          rfr_nxt[i]      = 1'b0;
          qdone_nxt[i]    = 1'b0;
          poisoned_nxt[i] = 1'b0;
          resp_nxt[i]     = RESP_OKAY;
          if (snoop_nxt[i] && snp_fast && s2_idx_r == IDX_W'(i)) begin
            state_nxt[i] = TS_SNOOP;
          end else if (snoop_nxt[i]) begin
            state_nxt[i]    = TS_ISSUE;
            need_snp_nxt[i] = 1'b1;
          end else begin
            state_nxt[i]    = TS_MEMWAIT;
            need_mrd_nxt[i] = 1'b1;
            mrd_out_nxt[i]  = 1'b1;
          end
        end else if (snoop_nxt[i] && snp_fast && s2_idx_r == IDX_W'(i)) begin
          state_nxt[i] = TS_SNOOP;
        end else if (snoop_nxt[i]) begin
          state_nxt[i]    = TS_ISSUE;
          need_snp_nxt[i] = 1'b1;
        end else if (rd_seen_nxt[wi(i)]) begin
          state_nxt[i]     = TS_OWNING;
          mark_pend_nxt[i] = 1'b1;
        end else begin
          state_nxt[i]     = TS_OWN;
          owned_nxt[wi(i)] = 1'b1;
        end
      end
    end

    // every ownership change asks waiting heads to check again
    if (owned_nxt != '0) ychk_done_nxt = '0;

    // return to the pool
    if (fr_pick_v) begin
      state_nxt[IDX_W'(fr_pick)] = TS_FREE;
      cam_clr[IDX_W'(fr_pick)]   = 1'b1;
    end
    if (fw_pick_v) begin
      state_nxt[RD_TRK+int'(fw_pick)] = TS_FREE;
      cam_clr[RD_TRK+int'(fw_pick)]   = 1'b1;
    end
  end

  // allocation accounting
  always_comb begin
    logic [TCNT_W-1:0] free_rd;
    logic [TCNT_W-1:0] free_wr;
    logic [TCNT_W-1:0] rsv_rd;
    logic [TCNT_W-1:0] rsv_wr;
    rd_cnt_nxt = rd_cnt_r;
    wr_cnt_nxt = wr_cnt_r;
    if (s0_new && !s0_new_wr) rd_cnt_nxt[s0_port] = rd_cnt_nxt[s0_port] + 1'b1;
    if (s0_new && s0_new_wr) wr_cnt_nxt[s0_port] = wr_cnt_nxt[s0_port] + 1'b1;
    if (fr_pick_v) rd_cnt_nxt[port_r[IDX_W'(fr_pick)]] = rd_cnt_nxt[port_r[IDX_W'(fr_pick)]] - 1'b1;
    if (fw_pick_v) begin
      wr_cnt_nxt[port_r[RD_TRK+int'(fw_pick)]] = wr_cnt_nxt[port_r[RD_TRK+int'(fw_pick)]] - 1'b1;
    end
    free_rd = TCNT_W'(RD_TRK);
    free_wr = TCNT_W'(WR_TRK);
    for (int p = 0; p < NUM_PORTS; p++) begin
      free_rd = free_rd - rd_cnt_nxt[p];
      free_wr = free_wr - wr_cnt_nxt[p];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      rsv_rd = '0;
      rsv_wr = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != p && rd_cnt_nxt[q] < TCNT_W'(RD_TRK_RSV)) begin
          rsv_rd = rsv_rd + TCNT_W'(RD_TRK_RSV) - rd_cnt_nxt[q];
        end
        if (q != p && wr_cnt_nxt[q] < TCNT_W'(WR_TRK_RSV)) begin
          rsv_wr = rsv_wr + TCNT_W'(WR_TRK_RSV) - wr_cnt_nxt[q];
        end
      end
      can_rd_nxt[p] = rd_cnt_nxt[p] < TCNT_W'(RD_TRK_CAP) && free_rd != '0 &&
                      (rd_cnt_nxt[p] < TCNT_W'(RD_TRK_RSV) || free_rd > rsv_rd);
      can_wr_nxt[p] = wr_cnt_nxt[p] < TCNT_W'(WR_TRK_CAP) && free_wr != '0 &&
                      (wr_cnt_nxt[p] < TCNT_W'(WR_TRK_RSV) || free_wr > rsv_wr);
    end
  end

  // next free trackers, excluding the one taken this cycle
  logic [RI_W-1:0] nf_rd_nxt;
  logic [WI_W-1:0] nf_wr_nxt;
  logic            nf_rd_v_nxt;
  logic            nf_wr_v_nxt;

  always_comb begin
    nf_rd_nxt   = '0;
    nf_wr_nxt   = '0;
    nf_rd_v_nxt = 1'b0;
    nf_wr_v_nxt = 1'b0;
    for (int i = RD_TRK - 1; i >= 0; i--) begin
      if (state_r[i] == TS_FREE && !(s0_new && !s0_new_wr && nf_rd_r == RI_W'(i))) begin
        nf_rd_nxt   = RI_W'(i);
        nf_rd_v_nxt = 1'b1;
      end
    end
    for (int w = WR_TRK - 1; w >= 0; w--) begin
      if (state_r[RD_TRK+w] == TS_FREE && !(s0_new && s0_new_wr && nf_wr_r == WI_W'(w))) begin
        nf_wr_nxt   = WI_W'(w);
        nf_wr_v_nxt = 1'b1;
      end
    end
  end

  // cam key written at arbitration, so the request behind sees it
  always_comb begin
    cam_wr_valid = s0_new;
    cam_wr_idx   = s0_new_wr ? IDX_W'(RD_TRK + int'(nf_wr_r)) : IDX_W'(nf_rd_r);
    cam_wr_addr  = s0_new_wr ? i_wq[s0_port].addr : i_rq[s0_port].addr;
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NT; i++) begin
        state_r[i]    <= TS_FREE;
        iwait_st_r[i] <= TS_FREE;
      end
      tok_r          <= '0;
      hov_r          <= '0;
      waiters_r      <= '0;
      joined_r       <= '0;
      need_snp_r     <= '0;
      defer_r        <= '0;
      elect_pend_r   <= '0;
      mark_pend_r    <= '0;
      iwait_r        <= '0;
      stale_r        <= '0;
      mrd_out_r      <= '0;
      mdata_r        <= '0;
      mod_r          <= '0;
      rfr_r          <= '0;
      qdone_r        <= '0;
      poisoned_r     <= '0;
      drain_rejoin_r <= '0;
      need_mrd_r     <= '0;
      need_rrf_r     <= '0;
      rrdy_pend_r    <= '0;
      rejoin_pend_r  <= '0;
      rd_seen_r      <= '0;
      ychk_done_r    <= '0;
      is_head_r      <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rd_cnt_r[p] <= '0;
        wr_cnt_r[p] <= '0;
      end
      can_rd_r    <= '0;
      can_wr_r    <= '0;
      nf_rd_r     <= '0;
      nf_wr_r     <= '0;
      stamp_ctr_r <= '0;
      rq_pop_r    <= '0;
      wq_pop_r    <= '0;
    end else begin
      state_r        <= state_nxt;
      iwait_st_r     <= iwait_st_nxt;
      tok_r          <= tok_nxt;
      hov_r          <= hov_nxt;
      waiters_r      <= waiters_nxt;
      joined_r       <= joined_nxt;
      need_snp_r     <= need_snp_nxt;
      defer_r        <= defer_nxt;
      elect_pend_r   <= elect_pend_nxt;
      mark_pend_r    <= mark_pend_nxt;
      iwait_r        <= iwait_nxt;
      stale_r        <= stale_nxt;
      mrd_out_r      <= mrd_out_nxt;
      mdata_r        <= mdata_nxt;
      mod_r          <= mod_nxt;
      rfr_r          <= rfr_nxt;
      qdone_r        <= qdone_nxt;
      poisoned_r     <= poisoned_nxt;
      drain_rejoin_r <= drain_rejoin_nxt;
      need_mrd_r     <= need_mrd_nxt;
      need_rrf_r     <= need_rrf_nxt;
      rrdy_pend_r    <= rrdy_pend_nxt;
      rejoin_pend_r  <= rejoin_pend_nxt;
      rd_seen_r      <= rd_seen_nxt;
      ychk_done_r    <= ychk_done_nxt;
      for (int w = 0; w < WR_TRK; w++) begin
        is_head_r[w] <= state_r[RD_TRK+w] != TS_FREE && seq_r[w] == heads_r[port_r[RD_TRK+w]];
      end
      rd_cnt_r    <= rd_cnt_nxt;
      wr_cnt_r    <= wr_cnt_nxt;
      can_rd_r    <= can_rd_nxt & {NUM_PORTS{nf_rd_v_nxt}};
      can_wr_r    <= can_wr_nxt & {NUM_PORTS{nf_wr_v_nxt}};
      nf_rd_r     <= nf_rd_nxt;
      nf_wr_r     <= nf_wr_nxt;
      stamp_ctr_r <= stamp_ctr_r + STAMP_W'(s0_new);
      rq_pop_r    <= '0;
      wq_pop_r    <= '0;
      if (s0_new && !s0_new_wr) rq_pop_r[s0_port] <= 1'b1;
      if (s0_new && s0_new_wr) wq_pop_r[s0_port] <= 1'b1;
    end
  end

  // table fields without reset
  always_ff @(posedge i_clk) begin
    snoop_r   <= snoop_nxt;
    port_r    <= port_nxt;
    stamp_r   <= stamp_nxt;
    tmo_r     <= tmo_nxt;
    iwait_e_r <= iwait_e_nxt;
    iwait_k_r <= iwait_k_nxt;
    spec_r    <= spec_nxt;
    pf_r      <= pf_nxt;
    watch_r   <= watch_nxt;
    rd_idx_r  <= rd_idx_nxt;
    resp_r    <= resp_nxt;
    full_r    <= full_nxt;
    seq_r     <= seq_nxt;
    heads_r   <= i_heads;
  end

  assign o_rq_pop = rq_pop_r;
  assign o_wq_pop = wq_pop_r;

  // request search pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r <= 1'b0;
      s2_v_r <= 1'b0;
    end else begin
      s1_v_r <= s0_new || s0_rejoin;
      s2_v_r <= s1_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_new_r  <= s0_new;
    s1_idx_r  <= s0_rejoin ? IDX_W'(rj_idx_w) : cam_wr_idx;
    s1_addr_r <= s0_rejoin ? keys[rj_idx_w] : cam_wr_addr;
    s2_new_r  <= s1_new_r;
    s2_idx_r  <= s1_idx_r;
  end

  // snoop search pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_v_r      <= 1'b0;
      p1_wake_r   <= 1'b0;
      p2_v_r      <= 1'b0;
      p2_toggle_r <= 1'b0;
    end else begin
      p1_v_r <= p0_take_vec || p0_take_ilk || p0_take_wake || p0_take_mark;
      p1_wake_r <= p0_take_wake;
      p2_v_r <= p1_v_r;
      if (p0_take_vec || p0_take_ilk) p2_toggle_r <= p0_take_vec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p0_take_mark) begin
      p1_op_r   <= P2_MARK;
      p1_idx_r  <= mk_pick;
      p1_addr_r <= keys[mk_pick];
    end else if (p0_take_vec) begin
      p1_op_r   <= elect_pend_r[p2_pick] ? P2_ELECT : P2_YCHK;
      p1_idx_r  <= p2_pick;
      p1_addr_r <= keys[p2_pick];
    end else if (p0_take_wake) begin
      p1_op_r   <= P2_INSNP;
      p1_idx_r  <= wk_pick;
      p1_addr_r <= keys[wk_pick];
    end else begin
      p1_op_r   <= P2_INSNP;
      p1_idx_r  <= '0;
      p1_addr_r <= ilk_head.addr;
    end
    p1_entry_r <= p0_take_wake ? iwait_e_r[wk_pick] : ilk_head.entry;
    p1_kind_r  <= p0_take_wake ? iwait_k_r[wk_pick] : ilk_head.kind;
    p2_op_r    <= p1_op_r;
    p2_idx_r   <= p1_idx_r;
    p2_entry_r <= p1_entry_r;
    p2_kind_r  <= p1_kind_r;
  end

  // election inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_in_v_r <= 1'b0;
    end else begin
      e_in_v_r <= p2_v_r && p2_op_r == P2_ELECT;
    end
  end

  always_ff @(posedge i_clk) begin
    e_in_h_r     <= p2_idx_r;
    // a released holder stands for election on its own line
    e_in_cand_r  <= snp_match & wait_vec & (~tok_r | p2_onehot_idx);
    e_in_first_r <= first_vec;
    e_in_line_r  <= snp_match;
  end

  // outputs to the buffers and the ownership logic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wa_valid      <= 1'b0;
      o_owned         <= '0;
      o_failed        <= '0;
      o_qdone         <= '0;
      o_yield         <= '0;
      o_keep_valid    <= 1'b0;
      o_pd_valid      <= 1'b0;
      o_ilk_rsp_valid <= 1'b0;
      o_perf_refetch  <= 1'b0;
      o_perf_replay   <= 1'b0;
    end else begin
      o_wa_valid <= s0_new && s0_new_wr;
      o_owned <= owned_nxt;
      o_failed <= failed_nxt;
      o_qdone <= qdone_pulse_nxt;
      o_yield <= yield_nxt;
      o_keep_valid    <= i_mrd_rsp_valid && i_mrd_rsp.trk < trk_idx_t'(RD_TRK) &&
                         !mod_r[RI_W'(i_mrd_rsp.trk)] &&
                         !(i_snp_rsp_valid && i_snp_rsp.trk == i_mrd_rsp.trk &&
                           i_snp_rsp.kind == SRES_MODIFIED) &&
                         (state_r[IDX_W'(i_mrd_rsp.trk)] == TS_SNOOP ||
                          state_r[IDX_W'(i_mrd_rsp.trk)] == TS_MEMWAIT);
      o_pd_valid <= pull_take;
      o_ilk_rsp_valid <= ilk_rsp_v_nxt;
      o_perf_refetch <= pull_take && pull_refetch;
      o_perf_replay <= e_apply_ok || (s2_valid_rejoin && s2_activate);
    end
  end

  always_ff @(posedge i_clk) begin
    o_wa.w       <= WR_TRK_W'(nf_wr_r);
    o_wa.port    <= s0_port;
    o_wa.seq     <= i_wq[s0_port].seq;
    o_wa.addr    <= i_wq[s0_port].addr;
    o_wa.snoop   <= i_wq[s0_port].snoop;
    o_wa.poison  <= i_wq[s0_port].poison;
    o_wa.full    <= &i_wq[s0_port].strb;
    o_wa.strb    <= i_wq[s0_port].strb;
    o_wa.data    <= i_wq[s0_port].data;
    o_keep_r     <= RD_TRK_W'(i_mrd_rsp.trk);
    o_pd.r       <= RD_TRK_W'(pull_r);
    o_pd.port    <= i_pull.port;
    o_pd.rd_idx  <= i_pull.rd_idx;
    o_pd.refetch <= pull_refetch;
    o_ilk_rsp    <= ilk_rsp_nxt;
  end

  // snoop, memory read and ready outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snp_valid  <= 1'b0;
      o_mrd_valid  <= 1'b0;
      o_rrf_valid  <= 1'b0;
      o_rrdy_valid <= 1'b0;
    end else begin
      if (snp_go) o_snp_valid <= 1'b1;
      else if (i_snp_ready) o_snp_valid <= 1'b0;
      if (mrd_go) o_mrd_valid <= 1'b1;
      else if (i_mrd_ready) o_mrd_valid <= 1'b0;
      if (rrf_load) o_rrf_valid <= 1'b1;
      else if (i_rrf_ready) o_rrf_valid <= 1'b0;
      if (rrdy_load) o_rrdy_valid <= 1'b1;
      else if (i_rrdy_ready) o_rrdy_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_go) begin
      o_snp.trk <= trk_idx_t'(snp_sel);
      o_snp.kind <= is_rd(
          int'(snp_sel)
      ) ? SNP_SR : full_r[WI_W'(snp_sel-IDX_W'(RD_TRK))] ? SNP_SI : SNP_SRI;
      o_snp.addr <= keys[snp_sel];
      o_snp.timeout <= tmo_r[snp_sel];
    end
    if (mrd_go) begin
      o_mrd.trk  <= trk_idx_t'(mrd_sel);
      o_mrd.addr <= keys[IDX_W'(mrd_sel)];
    end
    if (rrf_load) begin
      o_rrf.trk    <= trk_idx_t'(rf_pick);
      o_rrf.src    <= MSRC_RBUF;
      o_rrf.kind   <= MWR_REFRESH;
      o_rrf.urgent <= iwait_r[IDX_W'(rf_pick)];
      o_rrf.full   <= 1'b1;
      o_rrf.held   <= 1'b0;
      o_rrf.poison <= 1'b0;
      o_rrf.addr   <= keys[IDX_W'(rf_pick)];
    end
    if (rrdy_load) begin
      o_rrdy.port   <= port_r[IDX_W'(ry_pick)];
      o_rrdy.rd_idx <= rd_idx_r[ry_pick];
      o_rrdy.slice  <= SLICE_W'(SLICE);
      o_rrdy.trk    <= trk_idx_t'(ry_pick);
      o_rrdy.resp   <= rrdy_resp;
    end
  end

  // pull credits follow the answer slots in bhm_own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_cred_r    <= 2'(PD_SLOTS);
      pull_ready_r <= 1'b0;
    end else begin
      logic [1:0] cred;
      cred = pd_cred_r - 2'(pull_take) + 2'(i_pd_credit);
      pd_cred_r    <= cred;
      pull_ready_r <= cred != '0 && !i_rbuf_busy && !pull_take;
    end
  end

  assign o_pull_ready = pull_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      logic busy;
      busy = s1_v_r || s2_v_r || p1_v_r || p2_v_r || e_in_v_r || !ilk_empty || !err_empty ||
             o_snp_valid || o_mrd_valid || o_rrf_valid || o_rrdy_valid || o_pd_valid || o_wa_valid;
      for (int i = 0; i < NT; i++) begin
        if (state_r[i] != TS_FREE) busy = 1'b1;
      end
      o_idle <= !busy;
    end
  end

`ifndef SYNTHESIS
  a_pull_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_take |-> i_pull.trk < trk_idx_t'(RD_TRK) && i_pull.slice == SLICE_W'(SLICE) && state_r[IDX_W'(pull_r)] == TS_READY &&
                  i_pull.rd_idx == rd_idx_r[pull_r] && i_pull.port == port_r[IDX_W'(pull_r)])
  else $error("pull of a read that is not ready");
  a_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_v_r |-> $onehot0(s2_hold))
  else $error("two active trackers on one line");
  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ))
  else $error("snoop request changed while stalled");
  a_mrd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mrd_valid && !i_mrd_ready |=> o_mrd_valid && $stable(
      o_mrd
  ))
  else $error("memory read changed while stalled");
  a_rrdy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rrdy_valid && !i_rrdy_ready |=> o_rrdy_valid && $stable(
      o_rrdy
  ))
  else $error("ready notification changed while stalled");
  a_wfree_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wfree != '0 || i_wrequeue != '0 |-> (i_wfree & i_wrequeue) == '0)
  else $error("write freed and requeued at once");
  a_pd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_cred_r <= 2'(PD_SLOTS))
  else $error("pull credits out of range");
`endif

endmodule
