module bhm_trk_tbl
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK,
    localparam int NT = RD_TRK + WR_TRK,
    localparam int IDX_W = $clog2(NT),
    localparam int RI_W = $clog2(RD_TRK),
    localparam int WI_W = $clog2(WR_TRK)
) (
    input logic i_clk,
    input logic i_rst_n,
    input seq_t [NUM_PORTS-1:0] i_heads,

    // allocation and rejoin
    input logic                     i_s0_new,
    input logic                     i_s0_new_wr,
    input logic       [ PORT_W-1:0] i_s0_port,
    input logic       [ RD_TRK-1:0] i_rj_sel,
    input trk_alloc_t               i_alloc,
    input logic       [  IDX_W-1:0] i_alloc_idx,
    input logic       [   RI_W-1:0] i_nf_rd,
    input logic       [   WI_W-1:0] i_nf_wr,
    input logic       [STAMP_W-1:0] i_stamp,

    // stage two of the request port
    input logic             i_s2_valid,
    input logic [IDX_W-1:0] i_s2_idx,
    input logic [   NT-1:0] i_s2_onehot,
    input logic             i_s2_valid_new,
    input logic             i_s2_valid_rejoin,
    input logic             i_s2_repend,
    input logic             i_s2_activate,
    input logic             i_s2_defer,
    input logic [   NT-1:0] i_waiters_set,
    input logic [   NT-1:0] i_joined_set,
    input logic [   NT-1:0] i_req_match,

    // snoop search port
    input logic       [     NT-1:0] i_take_sel,
    input logic       [     NT-1:0] i_ychk_sel,
    input logic       [     NT-1:0] i_mark_sel,
    input logic       [     NT-1:0] i_wake_sel,
    input logic                     i_p2_insnp,
    input logic                     i_p2_mark,
    input logic       [  IDX_W-1:0] i_p2_idx,
    input logic       [INSNP_W-1:0] i_p2_entry,
    input isnp_type_e               i_p2_kind,
    input logic       [     NT-1:0] i_p2_hold,
    input logic       [ RD_TRK-1:0] i_stale_set,
    input logic       [     NT-1:0] i_iwait_set,
    input logic                     i_e_valid,
    input logic       [  IDX_W-1:0] i_e_holder,
    input logic                     i_e_win_valid,
    input logic       [  IDX_W-1:0] i_e_win,
    input logic       [     NT-1:0] i_e_line,
    input logic                     i_e_ibusy,

    // issue
    input  logic [    NT-1:0] i_snp_sel,
    input  logic              i_snp_fast,
    input  logic              i_mrd_fast_ok,
    input  logic [RD_TRK-1:0] i_mrd_sel,
    input  logic [RD_TRK-1:0] i_rrf_sel,
    output logic              o_mrd_fast,
    output logic [  RI_W-1:0] o_mrd_fast_idx,

    // read return
    input logic [RD_TRK-1:0] i_rrdy_sel,
    input logic [RD_TRK-1:0] i_rrdy_fail,
    input logic [RD_TRK-1:0] i_pull_sel,
    input logic              i_direct,
    input logic [  RI_W-1:0] i_direct_trk,
    input logic              i_pd_read,
    input logic [  RI_W-1:0] i_pd_read_r,

    // snoop and memory results
    input logic     i_snp_rsp_valid,
    // snoop and memory data go to the buffers in bhm_own
    /* verilator lint_off UNUSEDSIGNAL */
    input snp_rsp_t i_snp_rsp,
    input logic     i_snp_issued_valid,
    input trk_idx_t i_snp_issued_trk,
    input logic     i_qend_valid,
    input trk_idx_t i_qend_trk,
    input logic     i_qend_late,
    input logic     i_mrd_rsp_valid,
    input mrd_rsp_t i_mrd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     i_mrd_poisoned,
    input logic     i_snp_poisoned,
    input logic     i_mwr_hs_valid,
    input mwr_hs_t  i_mwr_hs,

    // ownership
    input  logic [  WR_TRK-1:0] i_wfree,
    input  logic [  WR_TRK-1:0] i_wrequeue,
    output logic [  WR_TRK-1:0] o_owned,
    output logic [  WR_TRK-1:0] o_failed,
    output logic [  WR_TRK-1:0] o_qdone,
    output logic                o_keep_valid,
    output logic [RD_TRK_W-1:0] o_keep_r,
    output logic                o_perf_replay,

    // table state
    output logic       [    NT-1:0]              o_cam_clr,
    output logic       [    NT-1:0]              o_is_free,
    output logic       [    NT-1:0]              o_is_alloc,
    output logic       [    NT-1:0]              o_wait,
    output logic       [    NT-1:0]              o_own,
    output logic       [    NT-1:0]              o_owning,
    output logic       [RD_TRK-1:0]              o_fetched,
    output logic       [RD_TRK-1:0]              o_ahead,
    output logic       [    NT-1:0]              o_miss_cls,
    output logic       [    NT-1:0]              o_holdw,
    output logic       [    NT-1:0]              o_first,
    output logic       [    NT-1:0]              o_hold,
    output logic       [    NT-1:0]              o_ahead_rd,
    output logic       [    NT-1:0]              o_tok,
    output logic       [    NT-1:0]              o_hov,
    output logic       [    NT-1:0]              o_iwait,
    output logic       [    NT-1:0]              o_snoop,
    output logic       [    NT-1:0]              o_defer,
    output logic       [    NT-1:0]              o_need_snp,
    output logic       [RD_TRK-1:0]              o_need_mrd,
    output logic       [RD_TRK-1:0]              o_need_rrf,
    output logic       [    NT-1:0]              o_elect_pend,
    output logic       [    NT-1:0]              o_mark_pend,
    output logic       [    NT-1:0]              o_ychk_req,
    output logic       [    NT-1:0]              o_wake_req,
    output logic       [RD_TRK-1:0]              o_rejoin_pend,
    output logic       [    NT-1:0][INSNP_W-1:0] o_iwait_entry,
    output isnp_type_e [    NT-1:0]              o_iwait_kind,
    output logic       [    NT-1:0][STAMP_W-1:0] o_stamps,
    output timeout_t   [    NT-1:0]              o_tmo,
    output logic       [WR_TRK-1:0]              o_full,
    output logic                                 o_rd_free,
    output logic       [PORT_W-1:0]              o_rd_free_port,
    output logic                                 o_rd_back,
    output logic                                 o_wr_free,
    output logic       [PORT_W-1:0]              o_wr_free_port,

    // read return fields
    output logic      [RD_TRK-1:0]               o_rrdy_pend,
    output logic      [RD_TRK-1:0]               o_ready,
    output logic      [RD_TRK-1:0]               o_memwait,
    output logic      [RD_TRK-1:0]               o_spec,
    output logic      [RD_TRK-1:0]               o_stale,
    output logic      [RD_TRK-1:0]               o_poisoned,
    output logic      [RD_TRK-1:0]               o_poison_fatal,
    output axi_resp_e [RD_TRK-1:0]               o_resp,
    output logic      [RD_TRK-1:0][  PORT_W-1:0] o_rd_port,
    output logic      [RD_TRK-1:0][RD_IDX_W-1:0] o_rd_idx,
    output logic                                 o_busy
);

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
  logic       [ PORT_W-1:0] port_r         [NT];
  logic       [ PORT_W-1:0] port_nxt       [NT];
  logic       [STAMP_W-1:0] stamp_r        [NT];
  logic       [STAMP_W-1:0] stamp_nxt      [NT];
  timeout_t                 tmo_r          [NT];
  timeout_t                 tmo_nxt        [NT];
  logic       [INSNP_W-1:0] iwait_e_r      [NT];
  logic       [INSNP_W-1:0] iwait_e_nxt    [NT];
  isnp_type_e               iwait_k_r      [NT];
  isnp_type_e               iwait_k_nxt    [NT];
  trk_state_e               iwait_st_r     [NT];
  trk_state_e               iwait_st_nxt   [NT];

  // read trackers
  trk_state_e [ RD_TRK-1:0] rd_state_r;
  trk_state_e [ RD_TRK-1:0] rd_state;
  trk_state_e [ RD_TRK-1:0] rd_leave_state;
  logic       [ RD_TRK-1:0] rd_leave;
  logic       [ RD_TRK-1:0] watch_r;
  logic       [ RD_TRK-1:0] passed_r;
  logic       [     NT-1:0] ahead_vec;

  // write trackers
  logic [WR_TRK-1:0] full_r, full_nxt;
  logic [WR_TRK-1:0] rd_seen_r, rd_seen_nxt;
  logic [WR_TRK-1:0] is_head_r;
  logic [WR_TRK-1:0] qdone_r, qdone_nxt;
  logic [WR_TRK-1:0] qlate_r, qlate_nxt;
  logic [NT-1:0] hold_r, hold_nxt;
  logic [RD_TRK-1:0] late_r;

  // per-cycle vectors
  logic [NT-1:0] wait_vec, own_vec, fetched_vec, miss_cls_vec, holdw_vec, first_vec;
  logic [NT-1:0] used_vec;
  logic [NT-1:0][PORT_W-1:0] port_vec;
  logic [NT-1:0] owning_vec;
  logic [WR_TRK-1:0] owned_nxt, failed_nxt, qdone_pulse_nxt;
  logic [NT-1:0] act_vec;
  logic [RD_TRK-1:0] act_mem_vec;

  // the free picks are used one-hot
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RI_W-1:0] fr_pick;
  logic [WI_W-1:0] fw_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RD_TRK-1:0] fr_req_r, fr_req_nxt, fr_grant;
  logic [RD_TRK-1:0] abuf_r, abuf_nxt;
  logic [WR_TRK-1:0] fw_req_r, fw_req_nxt, fw_grant;
  logic fr_pick_v;
  logic fw_pick_v;
  logic [NT-1:0] wake_req_r, wake_req_nxt;
  logic [NT-1:0] free_r, free_nxt;

  // state class vectors
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      wait_vec[i]     = state_r[i] == TS_WAIT;
      own_vec[i]      = state_r[i] == TS_OWN;
      fetched_vec[i]  = 1'b0;
      miss_cls_vec[i] = 1'b0;
      holdw_vec[i]    = 1'b0;
      owning_vec[i]   = state_r[i] == TS_OWNING;
      first_vec[i]    = 1'b0;
      if (is_rd(i)) begin
        first_vec[i] = late_r[i];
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


  // fetched reads whose ordering point may still be ahead; the port's head is seen late, so a
  // read can only be taken as ahead for too long, never as passed too early
  assign ahead_vec = fetched_vec & {{WR_TRK{1'b0}}, ~passed_r};

  // ordering fields and yield checks
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      used_vec[i] = state_r[i] != TS_FREE;
      port_vec[i] = port_r[i];
    end
  end

  bhm_trk_yield #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_yield (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_heads    (i_heads),
      .i_s0_new   (i_s0_new),
      .i_s0_new_wr(i_s0_new_wr),
      .i_seq      (i_alloc.seq),
      .i_point    (i_alloc.point),
      .i_nf_rd    (i_nf_rd),
      .i_nf_wr    (i_nf_wr),
      .i_used     (used_vec),
      .i_wait     (wait_vec),
      .i_tok      (tok_r),
      .i_port     (port_vec),
      .i_owned    (owned_nxt),
      .i_requeue  (i_wrequeue),
      .i_ychk_sel (i_ychk_sel),
      .o_head     (is_head_r),
      .o_passed   (passed_r),
      .o_late     (late_r),
      .o_ychk_req (o_ychk_req)
  );

  // an answer queued in bhm_own reads the tracker's read buffer entry later, so the tracker stays
  // out of the pool until that read is done, and no new read of it can write the entry first
  always_comb begin
    abuf_nxt = abuf_r | (i_direct ? '0 : i_rrdy_sel);
    if (i_pd_read) abuf_nxt[i_pd_read_r] = 1'b0;
  end

  // the free and pool requests are worked out from the next table state and held in registers,
  // so the wide arbiters behind them start from flops. each equals its expression on the table
  // registers in every cycle. the wake request is taken from the table registers instead and
  // comes one cycle late, with the entry woken in this cycle masked, to keep the table update
  // out of its path
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      // inbound waits end when the holder changes state or gives up the line
      wake_req_nxt[i] = iwait_r[i] && (state_r[i] != iwait_st_r[i] || !tok_r[i]) && !i_wake_sel[i];
      free_nxt[i]     = state_nxt[i] == TS_FREE;
    end

    // one read and one write tracker return to the pool per cycle
    for (int i = 0; i < RD_TRK; i++) begin
      fr_req_nxt[i] = state_nxt[i] == TS_DONE && !tok_nxt[i] && !iwait_nxt[i] && !abuf_nxt[i];
    end
    for (int w = 0; w < WR_TRK; w++) begin
      fw_req_nxt[w] = state_nxt[RD_TRK+w] == TS_DONE && !tok_nxt[RD_TRK+w] && !iwait_nxt[RD_TRK+w];
    end
  end

  assign o_wake_req = wake_req_r;

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_free_rd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fr_req_r),
      .i_advance  (1'b1),
      .o_grant    (fr_grant),
      .o_grant_idx(fr_pick),
      .o_valid    (fr_pick_v)
  );

  // a read answered from its arriving memory data reads no line buffer after its answer, so it
  // returns to the pool in the cycle of its answer, unless a tracker waiting in DONE is returned
  // in that cycle
  logic rd_back;
  logic [RD_TRK-1:0] back_sel;
  assign rd_back = i_direct && !tok_r[IDX_W'(i_direct_trk)] && !iwait_r[IDX_W'(i_direct_trk)] &&
                   !fr_pick_v;

  always_comb begin
    back_sel = '0;
    back_sel[i_direct_trk] = rd_back;
  end

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_free_wr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fw_req_r),
      .i_advance  (1'b1),
      .o_grant    (fw_grant),
      .o_grant_idx(fw_pick),
      .o_valid    (fw_pick_v)
  );

  // election result
  logic             e_apply_ok;
  logic [IDX_W-1:0] e_h;
  logic [IDX_W-1:0] e_w;
  assign e_h = i_e_holder;
  assign e_w = i_e_win;
  assign e_apply_ok = i_e_valid && i_e_win_valid && state_r[e_w] == TS_WAIT && (!tok_r[e_w] || e_w == e_h);

  // a holder (a freed or yielded write, or a read that skipped its snoop) passes the line to a
  // snooping successor without a snoop, unless an inbound snoop to the line is in the slice or
  // looks the line up in this cycle. a write successor owns the line, and a read successor whose
  // ordering point has passed skips its snoop
  logic e_hold_ok;
  logic e_pass_wr;
  logic e_pass_rd;
  logic e_pass;
  always_comb begin
    e_hold_ok = e_apply_ok && e_w != e_h && hold_r[e_h] && snoop_r[e_w] && !i_e_ibusy &&
                !iwait_r[e_h] && !i_iwait_set[e_h] && !(i_p2_insnp && i_p2_hold[e_h]);
    e_pass_wr = e_hold_ok && e_w >= IDX_W'(RD_TRK);
    e_pass_rd = e_hold_ok && e_w < IDX_W'(RD_TRK) && passed_r[RI_W'(e_w)];
    e_pass = e_pass_wr || e_pass_rd;
  end

  // read tracker fields, from the table registers and the results and picks of this cycle
  always_comb begin
    for (int i = 0; i < RD_TRK; i++) rd_state_r[i] = state_r[i];
  end

  bhm_trk_tbl_rd #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_rd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s0_new          (i_s0_new),
      .i_s0_new_wr       (i_s0_new_wr),
      .i_alloc           (i_alloc),
      .i_nf_rd           (i_nf_rd),
      .i_s2_valid        (i_s2_valid),
      .i_s2_idx          (i_s2_idx),
      .i_s2_valid_new    (i_s2_valid_new),
      .i_s2_valid_rejoin (i_s2_valid_rejoin),
      .i_s2_repend       (i_s2_repend),
      .i_s2_activate     (i_s2_activate),
      .i_state           (rd_state_r),
      .i_tok             (tok_r[RD_TRK-1:0]),
      .i_hov             (hov_r[RD_TRK-1:0]),
      .i_passed          (passed_r),
      .i_stale_set       (i_stale_set),
      .i_act             (act_vec[RD_TRK-1:0]),
      .i_act_mem         (act_mem_vec),
      .i_snp_rsp_valid   (i_snp_rsp_valid),
      .i_snp_rsp         (i_snp_rsp),
      .i_snp_issued_valid(i_snp_issued_valid),
      .i_snp_issued_trk  (i_snp_issued_trk),
      .i_qend_valid      (i_qend_valid),
      .i_qend_trk        (i_qend_trk),
      .i_qend_late       (i_qend_late),
      .i_mrd_rsp_valid   (i_mrd_rsp_valid),
      .i_mrd_rsp         (i_mrd_rsp),
      .i_mwr_hs_valid    (i_mwr_hs_valid),
      .i_mwr_hs          (i_mwr_hs),
      .i_mrd_poisoned    (i_mrd_poisoned),
      .i_snp_poisoned    (i_snp_poisoned),
      .i_mrd_fast_ok     (i_mrd_fast_ok),
      .o_mrd_fast        (o_mrd_fast),
      .o_mrd_fast_idx    (o_mrd_fast_idx),
      .o_keep_valid      (o_keep_valid),
      .o_keep_r          (o_keep_r),
      .i_rrdy_sel        (i_rrdy_sel),
      .i_rrdy_fail       (i_rrdy_fail),
      .i_pull_sel        (i_pull_sel),
      .i_rj_sel          (i_rj_sel),
      .i_mrd_sel         (i_mrd_sel),
      .i_rrf_sel         (i_rrf_sel),
      .o_state           (rd_state),
      .o_leave           (rd_leave),
      .o_leave_state     (rd_leave_state),
      .o_watch           (watch_r),
      .o_spec            (o_spec),
      .o_stale           (o_stale),
      .o_poisoned        (o_poisoned),
      .o_poison_fatal    (o_poison_fatal),
      .o_resp            (o_resp),
      .o_rd_idx          (o_rd_idx),
      .o_need_mrd        (o_need_mrd),
      .o_need_rrf        (o_need_rrf),
      .o_rrdy_pend       (o_rrdy_pend),
      .o_rejoin_pend     (o_rejoin_pend)
  );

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
    if (i_p2_insnp) defer_nxt = defer_r & ~i_p2_hold;
    elect_pend_nxt  = elect_pend_r;
    mark_pend_nxt   = mark_pend_r;
    iwait_nxt       = iwait_r;
    port_nxt        = port_r;
    stamp_nxt       = stamp_r;
    tmo_nxt         = tmo_r;
    iwait_e_nxt     = iwait_e_r;
    iwait_k_nxt     = iwait_k_r;
    iwait_st_nxt    = iwait_st_r;
    qdone_nxt       = qdone_r;
    qlate_nxt       = qlate_r;
    full_nxt        = full_r;
    rd_seen_nxt     = rd_seen_r;
    hold_nxt        = hold_r;
    owned_nxt       = '0;
    activate        = 1'b0;
    handover        = 1'b0;
    ho_state        = TS_FREE;
    failed_nxt      = '0;
    qdone_pulse_nxt = '0;
    o_cam_clr       = '0;
    act_vec         = '0;
    act_mem_vec     = '0;

    for (int i = 0; i < NT; i++) begin
      activate = 1'b0;
      handover = 1'b0;
      ho_state = state_nxt[i];

      // stage two of the request port
      if (i_s2_valid && i_s2_idx == IDX_W'(i)) begin
        if (i_s2_valid_new || i_s2_valid_rejoin) begin
          if (i_s2_activate) begin
            activate = 1'b1;
            waiters_nxt[i] = (i_req_match & wait_vec & ~i_s2_onehot) != '0;
            joined_nxt[i] = 1'b0;
            defer_nxt[i] = i_s2_defer && snoop_nxt[i];
          end else begin
            state_nxt[i] = TS_WAIT;
          end
          // a write that takes the line notes whether fetched reads of it must be marked
          if (!is_rd(i) && i_s2_valid_new) begin
            rd_seen_nxt[wi(i)] = (i_req_match & ahead_vec) != '0;
          end
        end
      end
      if (i_waiters_set[i]) waiters_nxt[i] = 1'b1;
      if (i_joined_set[i]) joined_nxt[i] = 1'b1;

      // ownership marks done
      if (!is_rd(i) && i_p2_mark && i_p2_idx == IDX_W'(i) && state_r[i] == TS_OWNING) begin
        state_nxt[i] = TS_OWN;
        owned_nxt[wi(i)] = 1'b1;
      end

      // inbound snoop waits on this holder
      if (i_iwait_set[i]) begin
        iwait_nxt[i]    = 1'b1;
        iwait_e_nxt[i]  = i_p2_entry;
        iwait_k_nxt[i]  = i_p2_kind;
        iwait_st_nxt[i] = state_r[i];
      end
      if (i_wake_sel[i]) iwait_nxt[i] = 1'b0;

      // an inbound snoop that finds the line ends the hold of its holder
      if (i_p2_insnp && i_p2_hold[i]) hold_nxt[i] = 1'b0;

      if (is_rd(i)) begin
        // results and picks of the read trackers
        state_nxt[i] = rd_state[i];
        handover     = rd_leave[i];
        ho_state     = rd_leave_state[i];
      end else begin
        // quarantine end from the snoop unit. it can come before the TIMEOUT result, and before
        // a LATE_MOD result that it announces, so the tracker leaves only once both have arrived
        if (i_qend_valid && i_qend_trk == trk_idx_t'(i)) begin
          qdone_nxt[wi(i)] = 1'b1;
          qlate_nxt[wi(i)] = i_qend_late;
        end

        if (i_snp_rsp_valid && i_snp_rsp.trk == trk_idx_t'(i)) begin
          unique case (i_snp_rsp.kind)
            SRES_MISS, SRES_MODIFIED: begin
              if (state_r[i] == TS_SNOOP) begin
                hold_nxt[i] = !(i_p2_insnp && i_p2_hold[i]);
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
            SRES_LATE_MOD: begin
              qlate_nxt[wi(i)] = 1'b0;
            end
            default: ;
          endcase
        end

        // quarantine ends
        if (state_nxt[i] == TS_QUAR && qdone_nxt[wi(i)] && !qlate_nxt[wi(i)]) begin
          state_nxt[i]           = TS_FAILW;
          qdone_pulse_nxt[wi(i)] = 1'b1;
          qdone_nxt[wi(i)]       = 1'b0;
        end

        if (i_wfree[wi(i)]) begin
          handover = 1'b1;
          ho_state = TS_DONE;
        end
        if (i_wrequeue[wi(i)]) begin
          handover = 1'b1;
          ho_state = TS_WAIT;
        end
      end

      // snoop handed to the snoop unit
      if (i_snp_sel[i]) begin
        need_snp_nxt[i] = 1'b0;
        state_nxt[i]    = TS_SNOOP;
      end

      // election result
      if (i_e_valid && e_h == IDX_W'(i)) begin
        if (e_apply_ok) begin
          hov_nxt[i] = 1'b0;
          if (e_w != IDX_W'(i)) tok_nxt[i] = 1'b0;
        end else if (joined_r[i] || i_joined_set[i]) begin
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
        if (!is_rd(i)) rd_seen_nxt[wi(i)] = (i_e_line & ahead_vec) != '0;
        defer_nxt[i] = iwait_r[e_h] || i_iwait_set[e_h];
      end

      if (i_take_sel[i]) elect_pend_nxt[i] = 1'b0;
      if (i_mark_sel[i]) mark_pend_nxt[i] = 1'b0;

      // the holder leaves the line to its waiters
      if (handover) begin
        state_nxt[i] = ho_state;
        if (tok_r[i]) begin
          if (waiters_r[i] || i_waiters_set[i]) begin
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
      act_vec[i] = activate;
      if (activate) begin
        tok_nxt[i]  = 1'b1;
        hold_nxt[i] = e_pass && e_w == IDX_W'(i);
        if (is_rd(i)) begin
          if (snoop_nxt[i] && !(e_pass && e_w == IDX_W'(i)) && i_snp_fast && i_s2_onehot[i]) begin
            state_nxt[i] = TS_SNOOP;
          end else if (snoop_nxt[i] && !(e_pass && e_w == IDX_W'(i))) begin
            state_nxt[i]    = TS_ISSUE;
            need_snp_nxt[i] = 1'b1;
          end else begin
            state_nxt[i]   = TS_MEMWAIT;
            act_mem_vec[i] = 1'b1;
          end
        end else if (snoop_nxt[i] && !(e_pass && e_w == IDX_W'(i)) && i_snp_fast &&
                     i_s2_onehot[i]) begin
          state_nxt[i] = TS_SNOOP;
        end else if (snoop_nxt[i] && !(e_pass && e_w == IDX_W'(i))) begin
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

    // allocation from a queue head. the loop never touches a free tracker, so the new tracker is
    // written after it, which keeps the allocation out of every path through the loop
    if (i_s0_new) begin
      state_nxt[i_alloc_idx] = TS_ALLOC;
      port_nxt[i_alloc_idx]  = i_s0_port;
      stamp_nxt[i_alloc_idx] = i_stamp;
      tmo_nxt[i_alloc_idx]   = i_alloc.timeout;
      if (i_s0_new_wr) full_nxt[i_nf_wr] = i_alloc.full;
    end
    if (i_s0_new && i_s0_new_wr) rd_seen_nxt[i_nf_wr] = 1'b0;
    if (i_s0_new) hold_nxt[i_alloc_idx] = 1'b0;
    if (i_s0_new) snoop_nxt[i_alloc_idx] = i_alloc.snoop;

    // return to the pool
    for (int i = 0; i < RD_TRK; i++) begin
      if (fr_grant[i] || back_sel[i]) begin
        state_nxt[i] = TS_FREE;
        o_cam_clr[i] = 1'b1;
      end
    end
    for (int w = 0; w < WR_TRK; w++) begin
      if (fw_grant[w]) begin
        state_nxt[RD_TRK+w] = TS_FREE;
        o_cam_clr[RD_TRK+w] = 1'b1;
      end
    end
  end


  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NT; i++) begin
        state_r[i]    <= TS_FREE;
        iwait_st_r[i] <= TS_FREE;
      end
      tok_r        <= '0;
      hov_r        <= '0;
      waiters_r    <= '0;
      joined_r     <= '0;
      need_snp_r   <= '0;
      defer_r      <= '0;
      elect_pend_r <= '0;
      mark_pend_r  <= '0;
      iwait_r      <= '0;
      qdone_r      <= '0;
      qlate_r      <= '0;
      rd_seen_r    <= '0;
      hold_r       <= '0;
      fr_req_r     <= '0;
      fw_req_r     <= '0;
      wake_req_r   <= '0;
      free_r       <= '1;
      abuf_r       <= '0;
    end else begin
      state_r      <= state_nxt;
      iwait_st_r   <= iwait_st_nxt;
      tok_r        <= tok_nxt;
      hov_r        <= hov_nxt;
      waiters_r    <= waiters_nxt;
      joined_r     <= joined_nxt;
      need_snp_r   <= need_snp_nxt;
      defer_r      <= defer_nxt;
      elect_pend_r <= elect_pend_nxt;
      mark_pend_r  <= mark_pend_nxt;
      iwait_r      <= iwait_nxt;
      qdone_r      <= qdone_nxt;
      qlate_r      <= qlate_nxt;
      rd_seen_r    <= rd_seen_nxt;
      hold_r       <= hold_nxt;
      fr_req_r     <= fr_req_nxt;
      fw_req_r     <= fw_req_nxt;
      wake_req_r   <= wake_req_nxt;
      free_r       <= free_nxt;
      abuf_r       <= abuf_nxt;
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
    full_r    <= full_nxt;
  end


  // outputs to the ownership logic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_owned       <= '0;
      o_failed      <= '0;
      o_qdone       <= '0;
      o_perf_replay <= 1'b0;
    end else begin
      o_owned <= owned_nxt;
      o_failed <= failed_nxt;
      o_qdone <= qdone_pulse_nxt;
      o_perf_replay <= e_apply_ok || (i_s2_valid_rejoin && i_s2_activate);
    end
  end

  // table state seen by the other stages
  always_comb begin
    for (int i = 0; i < NT; i++) begin
      o_is_free[i]     = free_r[i];
      o_is_alloc[i]    = state_r[i] == TS_ALLOC;
      o_iwait_entry[i] = iwait_e_r[i];
      o_iwait_kind[i]  = iwait_k_r[i];
      o_stamps[i]      = stamp_r[i];
      o_tmo[i]         = tmo_r[i];
    end
    for (int i = 0; i < RD_TRK; i++) begin
      o_ready[i]   = state_r[i] == TS_READY;
      o_memwait[i] = state_r[i] == TS_MEMWAIT;
      o_rd_port[i] = port_r[i];
    end
  end

  assign o_wait = wait_vec;
  assign o_own = own_vec;
  assign o_owning = owning_vec;
  assign o_fetched = fetched_vec[RD_TRK-1:0];
  assign o_ahead = ahead_vec[RD_TRK-1:0];
  assign o_miss_cls = miss_cls_vec;
  assign o_holdw = holdw_vec;
  assign o_first = first_vec;
  assign o_hold = hold_r;
  assign o_ahead_rd = {{WR_TRK{1'b0}}, ~passed_r};
  assign o_tok = tok_r;
  assign o_hov = hov_r;
  assign o_iwait = iwait_r;
  assign o_snoop = snoop_r;
  assign o_defer = defer_r;
  assign o_need_snp = need_snp_r;
  assign o_elect_pend = elect_pend_r;
  assign o_mark_pend = mark_pend_r;
  assign o_full = full_r;
  assign o_rd_free = fr_pick_v || rd_back;
  assign o_rd_back = rd_back;
  assign o_wr_free = fw_pick_v;

  // port of the returned trackers
  always_comb begin
    o_rd_free_port = '0;
    o_wr_free_port = '0;
    for (int i = 0; i < RD_TRK; i++) o_rd_free_port |= fr_grant[i] ? port_r[i] : '0;
    if (rd_back) o_rd_free_port = port_r[IDX_W'(i_direct_trk)];
    for (int w = 0; w < WR_TRK; w++) o_wr_free_port |= fw_grant[w] ? port_r[RD_TRK+w] : '0;
  end
  assign o_busy = ~o_is_free != '0;

`ifndef SYNTHESIS
  a_wfree_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wfree != '0 || i_wrequeue != '0 |-> (i_wfree & i_wrequeue) == '0)
  else $error("write freed and requeued at once");
  logic [NT-1:0] wake_req_chk;
  logic [NT-1:0] free_chk;
  logic [RD_TRK-1:0] fr_req_chk;
  logic [WR_TRK-1:0] fw_req_chk;

  always_comb begin
    for (int i = 0; i < NT; i++) begin
      wake_req_chk[i] = iwait_r[i] && (state_r[i] != iwait_st_r[i] || !tok_r[i]);
      free_chk[i]     = state_r[i] == TS_FREE;
    end
    for (int i = 0; i < RD_TRK; i++) begin
      fr_req_chk[i] = state_r[i] == TS_DONE && !tok_r[i] && !iwait_r[i] && !abuf_r[i];
    end
    for (int w = 0; w < WR_TRK; w++) begin
      fw_req_chk[w] = state_r[RD_TRK+w] == TS_DONE && !tok_r[RD_TRK+w] && !iwait_r[RD_TRK+w];
    end
  end

  // a request register that lags the table would free a tracker twice or wake a snoop late
  a_early_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_r == free_chk && fr_req_r == fr_req_chk && fw_req_r == fw_req_chk)
  else $error("request register differs from the table state");
  a_wake_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wake_req_r & ~wake_req_chk) == '0)
  else $error("inbound snoop woken without a change of its holder");
  a_hold_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_pass |-> tok_r[e_h] && (is_rd(
      int'(e_h)
  ) || state_r[e_h] == TS_DONE || state_r[e_h] == TS_WAIT))
  else $error("line passed on by a tracker that does not hold it");
  a_hold_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_r & o_is_alloc) == '0)
  else $error("tracker holds its line before it is active");
  a_free_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fr_grant & ~fr_req_chk) == '0 && (fw_grant & ~fw_req_chk) == '0)
  else $error("tracker returned to the pool before it is done");
  a_answer_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (abuf_r & (i_direct ? '0 : i_rrdy_sel)) == '0 && (!i_pd_read || abuf_r[i_pd_read_r]))
  else $error("read buffer answer of a tracker queued twice or done without one");
  // the port pulls again only after a queued answer has reached it, so a direct answer never
  // finds one still queued, and the early return needs no look at the queued bits
  a_direct_unqueued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_direct |-> !abuf_r[i_direct_trk])
  else $error("direct answer for a tracker with an answer still queued");
  a_back_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_back |-> rd_state[i_direct_trk] == TS_DONE && !rd_leave[i_direct_trk])
  else $error("read returned to the pool at an answer that does not end it");
  a_alloc_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s0_new |-> state_r[i_alloc_idx] == TS_FREE && !act_vec[i_alloc_idx])
  else $error("tracker activated in its allocation cycle");
  a_token_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tok_r & o_is_free) == '0)
  else $error("free tracker holds its line");
`endif

endmodule
