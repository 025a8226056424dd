module bhm_own
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int SLICE  = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker table
    input  logic                     i_wa_valid,
    input  wr_alloc_t                i_wa,
    input  logic      [  WR_TRK-1:0] i_owned,
    input  logic      [  WR_TRK-1:0] i_failed,
    input  logic      [  WR_TRK-1:0] i_qdone,
    input  logic      [  WR_TRK-1:0] i_yield,
    output logic      [  WR_TRK-1:0] o_wfree,
    output logic      [  WR_TRK-1:0] o_wrequeue,
    input  logic                     i_keep_valid,
    input  logic      [RD_TRK_W-1:0] i_keep_r,
    input  logic                     i_rrf_valid,
    output logic                     o_rrf_ready,
    input  mwr_cmd_t                 i_rrf,
    input  logic                     i_pd_valid,
    input  pd_cmd_t                  i_pd,
    output logic                     o_pd_credit,
    output logic                     o_pd_read,
    output logic      [RD_TRK_W-1:0] o_pd_read_r,
    output logic                     o_ilk_valid,
    input  logic                     i_ilk_ready,
    output ilk_req_t                 o_ilk,
    input  logic                     i_ilk_rsp_valid,
    input  ilk_rsp_t                 i_ilk_rsp,

    // lines with an inbound snoop in the slice
    output logic       [INSNP_DEPTH-1:0] o_isnp_busy,
    output line_addr_t [INSNP_DEPTH-1:0] o_isnp_addr,

    // snoop and memory results
    input  logic     i_snp_rsp_valid,
    input  snp_rsp_t i_snp_rsp,
    input  logic     i_mrd_rsp_valid,
    input  mrd_rsp_t i_mrd_rsp,
    output logic     o_mwr_valid,
    input  logic     i_mwr_ready,
    output mwr_req_t o_mwr,
    input  logic     i_mwr_hs_valid,
    input  mwr_hs_t  i_mwr_hs,
    input  logic     i_mwr_rsp_valid,
    input  mwr_rsp_t i_mwr_rsp,

    // ordering sideband
    output logic                     o_evt_valid,
    output own_evt_t                 o_evt,
    output logic                     o_rel_valid,
    output rel_req_t                 o_rel,
    input  logic     [NUM_PORTS-1:0] i_rel_rsp_valid,
    input  rel_rsp_t [NUM_PORTS-1:0] i_rel_rsp,
    input  logic     [NUM_PORTS-1:0] i_commit_valid,
    input  commit_t  [NUM_PORTS-1:0] i_commit,

    // fabric inbound snoops
    input  logic   i_isnp_valid,
    output logic   o_isnp_ready,
    input  isnp_t  i_isnp,
    output logic   o_iresp_valid,
    output iresp_t o_iresp,

    // responses
    output logic   o_wcpl_valid,
    input  logic   i_wcpl_ready,
    output wcpl_t  o_wcpl,
    output logic   o_pdata_valid,
    input  logic   i_pdata_ready,
    output pdata_t o_pdata,

    // status
    output logic o_perf_insnp,
    output logic o_perf_release,
    output logic o_perf_stall,
    output logic o_idle
);

  localparam int WI_W = $clog2(WR_TRK);

  typedef enum logic [2:0] {
    O_IDLE  = 3'd0,
    O_OWNED = 3'd1,
    O_REL   = 3'd2,
    O_RELWB = 3'd3,
    O_CMT   = 3'd4,
    O_ABT   = 3'd5,
    O_FAIL  = 3'd6,
    O_FIN   = 3'd7
  } own_state_e;

  // ownership state of write trackers
  own_state_e               ost_r    [WR_TRK];
  own_state_e               ost_nxt  [WR_TRK];
  logic       [ PORT_W-1:0] port_r   [WR_TRK];
  seq_t                     seq_r    [WR_TRK];
  line_addr_t               addr_r   [WR_TRK];
  logic       [INSNP_W-1:0] ins_e_r  [WR_TRK];
  logic       [INSNP_W-1:0] ins_e_nxt[WR_TRK];
  logic [WR_TRK-1:0] poison_r, full_r, nosnoop_r;
  logic [WR_TRK-1:0] held_r, held_nxt;
  logic [WR_TRK-1:0] qd_r, qd_nxt;
  logic [WR_TRK-1:0] rfr_r, rfr_nxt;
  logic [WR_TRK-1:0] ins_v_r, ins_v_nxt;
  logic [WR_TRK-1:0] ans_wait_r, ans_wait_nxt;
  logic [WR_TRK-1:0] ev_owned_r, ev_owned_nxt;
  logic [WR_TRK-1:0] ev_done_r, ev_done_nxt;
  logic [WR_TRK-1:0] ev_failed_r, ev_failed_nxt;
  logic [WR_TRK-1:0] lc_pend_r, lc_pend_nxt;
  logic [WR_TRK-1:0] rel_need_r, rel_need_nxt;
  logic [WR_TRK-1:0] rel_out_r, rel_out_nxt;
  logic [WR_TRK-1:0] wb_need_r, wb_need_nxt;
  logic [WR_TRK-1:0] wb_rfr_r, wb_rfr_nxt;
  logic [WR_TRK-1:0] fin_rq_r, fin_rq_nxt;
  logic [WR_TRK-1:0] wfree_nxt, wrequeue_nxt;
  logic [INSNP_DEPTH-1:0] ans_rel, ans_miss, retry;
  logic [WR_TRK-1:0] fin_miss_r, fin_miss_nxt;
  logic [INSNP_DEPTH-1:0] answered;

  // commit input register
  logic    [NUM_PORTS-1:0] commit_valid_r;
  commit_t [NUM_PORTS-1:0] commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_valid_r <= '0;
    else commit_valid_r <= i_commit_valid;
  end

  always_ff @(posedge i_clk) begin
    commit_r <= i_commit;
  end

  // inbound snoop queue
  logic                   hold_valid;
  logic                   hold_owning;
  logic [   WR_TRK_W-1:0] hold_w;
  logic [    INSNP_W-1:0] hold_entry;
  logic                   isnp_idle;

  bhm_own_isnp u_isnp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_isnp_valid   (i_isnp_valid),
      .o_isnp_ready   (o_isnp_ready),
      .i_isnp         (i_isnp),
      .o_iresp_valid  (o_iresp_valid),
      .o_iresp        (o_iresp),
      .o_ilk_valid    (o_ilk_valid),
      .i_ilk_ready    (i_ilk_ready),
      .o_ilk          (o_ilk),
      .i_ilk_rsp_valid(i_ilk_rsp_valid),
      .i_ilk_rsp      (i_ilk_rsp),
      .o_hold_valid   (hold_valid),
      .o_hold_w       (hold_w),
      .o_hold_owning  (hold_owning),
      .o_hold_entry   (hold_entry),
      .i_ans_rel      (ans_rel),
      .i_ans_miss     (ans_miss),
      .i_retry        (retry),
      .o_answered     (answered),
      .o_line_busy    (o_isnp_busy),
      .o_line_addr    (o_isnp_addr),
      .o_perf_insnp   (o_perf_insnp),
      .o_perf_stall   (o_perf_stall),
      .o_idle         (isnp_idle)
  );

  // memory write selection: writes an inbound snoop waits on go first
  logic [WR_TRK-1:0] urg_req, nrm_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WR_TRK-1:0] urg_grant, nrm_grant, ev_grant, rel_grant, lc_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WI_W-1:0] urg_idx, nrm_idx, ev_idx, rel_idx, lc_idx;
  logic urg_v, nrm_v, ev_v, rel_v, lc_v;
  logic     rrf_empty;
  mwr_cmd_t rrf_head;
  logic cmd_valid, cmd_take;
  logic                cmd_is_wr;
  logic     [WI_W-1:0] cmd_w;
  mwr_cmd_t            cmd;
  logic                mwr_toggle_r;
  logic                rrf_full;
  logic                buf_idle;
  logic                stage_valid_r;
  logic                stage_ready;
  mwr_cmd_t            stage_r;

  logic                dir_valid;
  logic     [WI_W-1:0] dir_w;
  logic                dir_take;
  logic                buf_valid;
  logic                buf_ready;
  mwr_cmd_t            buf_cmd;
  mwr_cmd_t            dir_cmd;

  // a write-back is started only with a completion entry kept for it, because its data handshake
  // and memory response cannot wait, while the completion can wait for the port crossbar
  localparam int CPL_USED_W = $clog2(WCPL_DEPTH + 1);
  logic [CPL_USED_W-1:0] cpl_used_r;
  logic [CPL_USED_W-1:0] cpl_used_nxt;
  logic                  cpl_room_r;
  logic                  wb_take;
  logic [    WR_TRK-1:0] wb_allowed;

  assign wb_allowed = cpl_room_r ? '1 : wb_rfr_r;
  assign urg_req = wb_need_r & ins_v_r & wb_allowed;
  assign nrm_req = wb_need_r & ~ins_v_r & wb_allowed;

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_urg_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (urg_req),
      .i_advance  (cmd_take && urg_v),
      .o_grant    (urg_grant),
      .o_grant_idx(urg_idx),
      .o_valid    (urg_v)
  );

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_nrm_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (nrm_req),
      .i_advance  (cmd_take && !urg_v && cmd_is_wr),
      .o_grant    (nrm_grant),
      .o_grant_idx(nrm_idx),
      .o_valid    (nrm_v)
  );

  bhm_fifo #(
      .WIDTH($bits(mwr_cmd_t)),
      .DEPTH(2)
  ) u_rrf_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rrf_valid && o_rrf_ready),
      .i_data (i_rrf),
      .o_full (rrf_full),
      .i_pop  (cmd_take && !cmd_is_wr),
      .o_data (rrf_head),
      .o_empty(rrf_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_rrf_ready = !rrf_full;

  always_comb begin
    cmd_is_wr = urg_v || (nrm_v && (rrf_empty || !mwr_toggle_r));
    cmd_w     = urg_v ? urg_idx : nrm_idx;
    cmd_valid = cmd_is_wr || !rrf_empty;
    if (cmd_is_wr) begin
      cmd.trk    = trk_idx_t'(RD_TRK) + trk_idx_t'(cmd_w);
      cmd.src    = wb_rfr_r[cmd_w] ? MSRC_FBUF : MSRC_WBUF;
      cmd.kind   = wb_rfr_r[cmd_w] ? MWR_REFRESH : MWR_WRITEBACK;
      cmd.urgent = ins_v_r[cmd_w];
      cmd.full   = full_r[cmd_w];
      cmd.held   = held_r[cmd_w];
      cmd.poison = poison_r[cmd_w];
      cmd.addr   = addr_r[cmd_w];
    end else begin
      cmd = rrf_head;
    end
  end

  // the picked command is registered before it addresses the line buffers, to keep the pick
  // out of the register file address
  assign cmd_take = cmd_valid && (!stage_valid_r || stage_ready);

  // a commit that finds no write-back waiting reads its buffer straight from the commit
  // register, so the input register costs no cycle. its pick is over four ports only, which
  // keeps it short enough for the buffer address
  always_comb begin
    dir_valid = 1'b0;
    dir_w     = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (commit_valid_r[p] && commit_r[p].kind == CMT_COMMIT &&
          commit_r[p].trk >= trk_idx_t'(RD_TRK)) begin
        dir_valid = 1'b1;
        dir_w     = WI_W'(commit_r[p].trk - trk_idx_t'(RD_TRK));
      end
    end
    dir_valid = dir_valid && (ost_r[dir_w] == O_OWNED || ost_r[dir_w] == O_REL) &&
                !cmd_valid && !stage_valid_r && cpl_room_r;

    dir_cmd.trk    = trk_idx_t'(RD_TRK) + trk_idx_t'(dir_w);
    dir_cmd.src    = MSRC_WBUF;
    dir_cmd.kind   = MWR_WRITEBACK;
    dir_cmd.urgent = ins_v_r[dir_w];
    dir_cmd.full   = full_r[dir_w];
    dir_cmd.held   = held_r[dir_w];
    dir_cmd.poison = poison_r[dir_w];
    dir_cmd.addr   = addr_r[dir_w];
  end

  assign buf_valid = stage_valid_r || dir_valid;
  assign buf_cmd   = stage_valid_r ? stage_r : dir_cmd;
  assign stage_ready = buf_ready && stage_valid_r;
  assign dir_take  = dir_valid && buf_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (!stage_valid_r || stage_ready) begin
      stage_valid_r <= cmd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) stage_r <= cmd;
  end

  // line buffers
  bhm_own_buf #(
      .RD_TRK(RD_TRK),
      .WR_TRK(WR_TRK)
  ) u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wa_valid     (i_wa_valid),
      .i_wa           (i_wa),
      .i_snp_rsp_valid(i_snp_rsp_valid),
      .i_snp_rsp      (i_snp_rsp),
      .i_mrd_rsp_valid(i_mrd_rsp_valid),
      .i_mrd_rsp      (i_mrd_rsp),
      .i_keep_valid   (i_keep_valid),
      .i_keep_r       (i_keep_r),
      .i_cmd_valid    (buf_valid),
      .o_cmd_ready    (buf_ready),
      .i_cmd          (buf_cmd),
      .i_rbuf_cmd     (stage_valid_r && stage_r.src == MSRC_RBUF),
      .i_rbuf_trk     (stage_r.trk),
      .o_mwr_valid    (o_mwr_valid),
      .i_mwr_ready    (i_mwr_ready),
      .o_mwr          (o_mwr),
      .i_pd_valid     (i_pd_valid),
      .i_pd           (i_pd),
      .o_pdata_valid  (o_pdata_valid),
      .i_pdata_ready  (i_pdata_ready),
      .o_pdata        (o_pdata),
      .o_pd_credit    (o_pd_credit),
      .o_pd_read      (o_pd_read),
      .o_pd_read_r    (o_pd_read_r),
      .o_idle         (buf_idle)
  );

  // write completions in memory response order
  logic hs_wb, hs_rfr, rsp_wb;
  logic [WI_W-1:0] hs_w;
  logic cpl_valid, cpl_pop, cpl_empty;
  wcpl_t cpl_head;

  assign hs_w = WI_W'(i_mwr_hs.trk - trk_idx_t'(RD_TRK));
  assign hs_wb = i_mwr_hs_valid && i_mwr_hs.kind == MWR_WRITEBACK;
  assign hs_rfr = i_mwr_hs_valid && i_mwr_hs.kind == MWR_REFRESH &&
                  i_mwr_hs.trk >= trk_idx_t'(RD_TRK);
  assign rsp_wb = i_mwr_rsp_valid && i_mwr_rsp.kind == MWR_WRITEBACK;

  bhm_own_cpl u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (hs_wb),
      .i_port       (port_r[hs_w]),
      .i_seq        (seq_r[hs_w]),
      .i_bresp_valid(rsp_wb),
      .i_bresp      (i_mwr_rsp.resp),
      .o_valid      (cpl_valid),
      .o_head       (cpl_head),
      .i_pop        (cpl_pop),
      .o_empty      (cpl_empty)
  );

  // event, release and local completion pickers
  logic [WR_TRK-1:0] ev_req;
  logic wcpl_load, lc_take, cpl_toggle_r;
  logic ev_fast;
  logic [WI_W-1:0] ev_fast_w;
  assign ev_req = ev_owned_r | ev_done_r | ev_failed_r;

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_ev_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ev_req),
      .i_advance  (1'b1),
      .o_grant    (ev_grant),
      .o_grant_idx(ev_idx),
      .o_valid    (ev_v)
  );

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_rel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rel_need_r & ~ev_owned_r),
      .i_advance  (1'b1),
      .o_grant    (rel_grant),
      .o_grant_idx(rel_idx),
      .o_valid    (rel_v)
  );

  bhm_rr_arb #(
      .N(WR_TRK)
  ) u_lc_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (lc_pend_r & ~ev_failed_r),
      .i_advance  (lc_take),
      .o_grant    (lc_grant),
      .o_grant_idx(lc_idx),
      .o_valid    (lc_v)
  );

  assign wcpl_load = (lc_v || cpl_valid) && (!o_wcpl_valid || i_wcpl_ready);
  assign lc_take   = wcpl_load && lc_v && (!cpl_valid || cpl_toggle_r);
  assign cpl_pop   = wcpl_load && !lc_take;

  // completion entries kept from the write-back pick to the completion leaving
  assign wb_take      = (cmd_take && cmd_is_wr && !wb_rfr_r[cmd_w]) || dir_take;
  assign cpl_used_nxt = cpl_used_r + CPL_USED_W'(wb_take) - CPL_USED_W'(cpl_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_used_r <= '0;
      cpl_room_r <= 1'b0;
    end else begin
      cpl_used_r <= cpl_used_nxt;
      cpl_room_r <= cpl_used_nxt < CPL_USED_W'(WCPL_DEPTH);
    end
  end

  // an owned report goes out the cycle it arrives when no other report waits
  always_comb begin
    ev_fast   = 1'b0;
    ev_fast_w = '0;
    for (int w = WR_TRK - 1; w >= 0; w--) begin
      if (i_owned[w] && !ev_v) begin
        ev_fast   = 1'b1;
        ev_fast_w = WI_W'(w);
      end
    end
  end

  // ownership state update
  always_comb begin
    logic finish;
    ost_nxt       = ost_r;
    held_nxt      = held_r;
    qd_nxt        = qd_r;
    rfr_nxt       = rfr_r;
    ins_v_nxt     = ins_v_r;
    ins_e_nxt     = ins_e_r;
    ans_wait_nxt  = ans_wait_r;
    ev_owned_nxt  = ev_owned_r;
    ev_done_nxt   = ev_done_r;
    ev_failed_nxt = ev_failed_r;
    lc_pend_nxt   = lc_pend_r;
    rel_need_nxt  = rel_need_r;
    rel_out_nxt   = rel_out_r;
    wb_need_nxt   = wb_need_r;
    wb_rfr_nxt    = wb_rfr_r;
    fin_rq_nxt    = fin_rq_r;
    wfree_nxt     = '0;
    wrequeue_nxt  = '0;
    ans_rel       = '0;
    ans_miss      = '0;
    fin_miss_nxt  = fin_miss_r;
    retry         = '0;
    finish        = 1'b0;

    for (int w = 0; w < WR_TRK; w++) begin
      trk_idx_t t;
      t = trk_idx_t'(RD_TRK + w);
      finish = 1'b0;

      // new write line
      if (i_wa_valid && i_wa.w == WR_TRK_W'(w)) begin
        held_nxt[w]      = 1'b0;
        qd_nxt[w]        = 1'b0;
        rfr_nxt[w]       = 1'b0;
        ins_v_nxt[w]     = 1'b0;
        ans_wait_nxt[w]  = 1'b0;
        ev_owned_nxt[w]  = 1'b0;
        ev_done_nxt[w]   = 1'b0;
        ev_failed_nxt[w] = 1'b0;
        lc_pend_nxt[w]   = 1'b0;
        rel_need_nxt[w]  = 1'b0;
        wb_need_nxt[w]   = 1'b0;
      end

      // cpu line from the snoop
      if (i_snp_rsp_valid && i_snp_rsp.trk == t) begin
        if (i_snp_rsp.kind == SRES_MODIFIED) held_nxt[w] = 1'b1;
        if (i_snp_rsp.kind == SRES_LATE_MOD) begin
          rfr_nxt[w]     = 1'b1;
          wb_need_nxt[w] = 1'b1;
          wb_rfr_nxt[w]  = 1'b1;
        end
      end

      if (i_owned[w]) begin
        ost_nxt[w]      = ins_v_r[w] ? O_REL : O_OWNED;
        rel_need_nxt[w] = ins_v_r[w];
        ev_owned_nxt[w] = !(ev_fast && ev_fast_w == WI_W'(w));
      end
      if (i_failed[w]) begin
        ost_nxt[w]       = O_FAIL;
        ev_failed_nxt[w] = 1'b1;
        lc_pend_nxt[w]   = 1'b1;
      end
      if (i_qdone[w]) qd_nxt[w] = 1'b1;

      // commit and abort
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_valid_r[p] && commit_r[p].trk == t &&
            (ost_r[w] == O_OWNED || ost_r[w] == O_REL)) begin
          rel_need_nxt[w] = 1'b0;
          if (commit_r[p].kind == CMT_COMMIT) begin
            ost_nxt[w]     = O_CMT;
            wb_need_nxt[w] = 1'b1;
            wb_rfr_nxt[w]  = 1'b0;
          end else if (held_r[w]) begin
            ost_nxt[w]     = O_ABT;
            wb_need_nxt[w] = 1'b1;
            wb_rfr_nxt[w]  = 1'b1;
          end else begin
            ost_nxt[w]      = O_FIN;
            fin_rq_nxt[w]   = 1'b0;
            fin_miss_nxt[w] = 1'b1;
            lc_pend_nxt[w]  = 1'b1;
          end
        end
      end

      // release answers. a refusal can come one cycle ahead of its commit, which waits in the
      // input register and then finds the write owned again. a write is not freed while its
      // answer is on the way
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_rel_rsp_valid[p] && i_rel_rsp[p].trk == t) rel_out_nxt[w] = 1'b0;
        if (i_rel_rsp_valid[p] && i_rel_rsp[p].trk == t && ost_nxt[w] == O_REL) begin
          if (i_rel_rsp[p].granted) begin
            rel_need_nxt[w] = 1'b0;
            if (held_r[w]) begin
              ost_nxt[w]     = O_RELWB;
              wb_need_nxt[w] = 1'b1;
              wb_rfr_nxt[w]  = 1'b1;
            end else begin
              ost_nxt[w]      = O_FIN;
              fin_rq_nxt[w]   = 1'b1;
              fin_miss_nxt[w] = 1'b0;
            end
          end else begin
            ost_nxt[w] = O_OWNED;
          end
        end
      end

      // yield to a waiting commit head
      if (i_yield[w] && ost_nxt[w] == O_OWNED) begin
        ost_nxt[w]      = O_REL;
        rel_need_nxt[w] = 1'b1;
      end

      // inbound snoop on an owned line
      // a write still marking its reads takes the snoop now and releases once it is owned
      if (hold_valid && hold_w == WR_TRK_W'(w)) begin
        if (ost_nxt[w] == O_IDLE && !hold_owning) begin
          retry[hold_entry] = 1'b1;
        end else begin
          ins_v_nxt[w] = 1'b1;
          ins_e_nxt[w] = hold_entry;
          if (ost_nxt[w] == O_OWNED) begin
            ost_nxt[w]      = O_REL;
            rel_need_nxt[w] = 1'b1;
          end
        end
      end

      if (rel_v && rel_idx == WI_W'(w)) begin
        rel_need_nxt[w] = 1'b0;
        rel_out_nxt[w]  = 1'b1;
      end
      if (cmd_take && cmd_is_wr && cmd_w == WI_W'(w)) wb_need_nxt[w] = 1'b0;
      if (dir_take && dir_w == WI_W'(w)) wb_need_nxt[w] = 1'b0;

      // data handshakes
      if (hs_wb && hs_w == WI_W'(w) && ost_r[w] == O_CMT) begin
        held_nxt[w] = 1'b0;
        if (nosnoop_r[w]) ev_done_nxt[w] = 1'b1;
        ost_nxt[w]      = O_FIN;
        fin_rq_nxt[w]   = 1'b0;
        fin_miss_nxt[w] = 1'b0;
      end
      if (hs_rfr && hs_w == WI_W'(w)) begin
        unique case (ost_r[w])
          O_RELWB: begin
            held_nxt[w]     = 1'b0;
            ost_nxt[w]      = O_FIN;
            fin_rq_nxt[w]   = 1'b1;
            fin_miss_nxt[w] = 1'b0;
          end
          O_ABT: begin
            held_nxt[w]     = 1'b0;
            lc_pend_nxt[w]  = 1'b1;
            ost_nxt[w]      = O_FIN;
            fin_rq_nxt[w]   = 1'b0;
            fin_miss_nxt[w] = 1'b1;
          end
          default: rfr_nxt[w] = 1'b0;
        endcase
      end

      if (ev_v && ev_idx == WI_W'(w)) begin
        if (ev_owned_r[w]) ev_owned_nxt[w] = 1'b0;
        else if (ev_done_r[w]) ev_done_nxt[w] = 1'b0;
        else ev_failed_nxt[w] = 1'b0;
      end
      if (lc_take && lc_idx == WI_W'(w)) lc_pend_nxt[w] = 1'b0;

      if (ost_r[w] == O_FAIL && qd_r[w] && !rfr_r[w] && !wb_need_r[w]) begin
        ost_nxt[w]      = O_FIN;
        fin_rq_nxt[w]   = 1'b0;
        fin_miss_nxt[w] = 1'b1;
      end

      // answer an attached inbound snoop before the line can be snooped again
      if (ins_v_r[w] && ans_wait_r[w] && answered[ins_e_r[w]]) begin
        ins_v_nxt[w]    = 1'b0;
        ans_wait_nxt[w] = 1'b0;
      end
      if ((ost_r[w] == O_FIN || ost_nxt[w] == O_FIN) && ins_v_r[w] && !ans_wait_r[w]) begin
        if (fin_miss_nxt[w]) ans_miss[ins_e_r[w]] = 1'b1;
        else ans_rel[ins_e_r[w]] = 1'b1;
        ans_wait_nxt[w] = 1'b1;
      end

      // a committed write-back with nothing else pending is freed at its data handshake
      finish = (ost_r[w] == O_FIN ||
                (hs_wb && hs_w == WI_W'(w) && ost_r[w] == O_CMT && !nosnoop_r[w])) &&
               ost_nxt[w] == O_FIN && !ins_v_r[w] && !ins_v_nxt[w] &&
               !rel_out_r[w] &&
               !ev_owned_r[w] && !ev_done_r[w] && !ev_failed_r[w] && !lc_pend_r[w];
      if (finish) begin
        ost_nxt[w] = O_IDLE;
        if (fin_rq_nxt[w]) wrequeue_nxt[w] = 1'b1;
        else wfree_nxt[w] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WR_TRK; w++) begin
        ost_r[w] <= O_IDLE;
      end
      held_r         <= '0;
      qd_r           <= '0;
      rfr_r          <= '0;
      ins_v_r        <= '0;
      ans_wait_r     <= '0;
      ev_owned_r     <= '0;
      ev_done_r      <= '0;
      ev_failed_r    <= '0;
      lc_pend_r      <= '0;
      rel_need_r     <= '0;
      rel_out_r      <= '0;
      wb_need_r      <= '0;
      o_wfree        <= '0;
      o_wrequeue     <= '0;
      o_evt_valid    <= 1'b0;
      o_rel_valid    <= 1'b0;
      o_wcpl_valid   <= 1'b0;
      mwr_toggle_r   <= 1'b0;
      cpl_toggle_r   <= 1'b0;
      o_perf_release <= 1'b0;
      o_idle         <= 1'b0;
    end else begin
      ost_r       <= ost_nxt;
      held_r      <= held_nxt;
      qd_r        <= qd_nxt;
      rfr_r       <= rfr_nxt;
      ins_v_r     <= ins_v_nxt;
      ans_wait_r  <= ans_wait_nxt;
      ev_owned_r  <= ev_owned_nxt;
      ev_done_r   <= ev_done_nxt;
      ev_failed_r <= ev_failed_nxt;
      lc_pend_r   <= lc_pend_nxt;
      rel_need_r  <= rel_need_nxt;
      rel_out_r   <= rel_out_nxt;
      wb_need_r   <= wb_need_nxt;
      o_wfree     <= wfree_nxt;
      o_wrequeue  <= wrequeue_nxt;
      o_evt_valid <= ev_v || ev_fast;
      o_rel_valid <= rel_v;
      if (wcpl_load) o_wcpl_valid <= 1'b1;
      else if (i_wcpl_ready) o_wcpl_valid <= 1'b0;
      if (cmd_take) mwr_toggle_r <= !cmd_is_wr;
      if (wcpl_load) cpl_toggle_r <= !lc_take;
      o_perf_release <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_rel_rsp_valid[p] && i_rel_rsp[p].granted) o_perf_release <= 1'b1;
      end
      o_idle <= isnp_idle && buf_idle && cpl_empty && rrf_empty && !stage_valid_r &&
                commit_valid_r == '0 && ev_req == '0 &&
                lc_pend_r == '0 && rel_need_r == '0 && rel_out_r == '0 && wb_need_r == '0 && !o_wcpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ins_e_r <= ins_e_nxt;
    wb_rfr_r <= wb_rfr_nxt;
    fin_rq_r <= fin_rq_nxt;
    fin_miss_r <= fin_miss_nxt;
    if (i_wa_valid) begin
      port_r[WI_W'(i_wa.w)]    <= i_wa.port;
      seq_r[WI_W'(i_wa.w)]     <= i_wa.seq;
      addr_r[WI_W'(i_wa.w)]    <= i_wa.addr;
      poison_r[WI_W'(i_wa.w)]  <= i_wa.poison;
      full_r[WI_W'(i_wa.w)]    <= i_wa.full;
      nosnoop_r[WI_W'(i_wa.w)] <= !i_wa.snoop;
    end
    if (ev_fast) begin
      o_evt.kind <= OEVT_OWNED;
      o_evt.port <= port_r[ev_fast_w];
      o_evt.seq  <= seq_r[ev_fast_w];
      o_evt.trk  <= trk_idx_t'(RD_TRK) + trk_idx_t'(ev_fast_w);
    end else begin
      o_evt.kind <= ev_owned_r[ev_idx] ? OEVT_OWNED : ev_done_r[ev_idx] ? OEVT_DONE : OEVT_FAILED;
      o_evt.port <= port_r[ev_idx];
      o_evt.seq  <= seq_r[ev_idx];
      o_evt.trk  <= trk_idx_t'(RD_TRK) + trk_idx_t'(ev_idx);
    end
    o_evt.slice <= SLICE_W'(SLICE);
    o_rel.port  <= port_r[rel_idx];
    o_rel.seq   <= seq_r[rel_idx];
    o_rel.slice <= SLICE_W'(SLICE);
    o_rel.trk   <= trk_idx_t'(RD_TRK) + trk_idx_t'(rel_idx);
    if (wcpl_load) begin
      if (lc_take) begin
        o_wcpl.port <= port_r[lc_idx];
        o_wcpl.seq  <= seq_r[lc_idx];
        o_wcpl.resp <= RESP_SLVERR;
      end else begin
        o_wcpl <= cpl_head;
      end
    end
  end

`ifndef SYNTHESIS
  // a refusal may meet its commit still in the input register
  logic [NUM_PORTS-1:0] refuse_commit_in;

  always_comb begin
    refuse_commit_in = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (i_commit_valid[q] && i_commit[q].trk == i_rel_rsp[p].trk) refuse_commit_in[p] = 1'b1;
      end
    end
  end

  // the ordering unit takes a release only for a write whose owned report it has, so a release
  // waits until that report has left the event queue
  a_rel_after_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_v |-> !ev_owned_r[rel_idx])
  else $error("release sent ahead of its owned report");

  // a new write line leaves the state alone because its tracker was freed idle, which keeps
  // the allocation out of the inbound snoop answer
  a_wa_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wa_valid |-> ost_r[WI_W'(i_wa.w)] == O_IDLE)
  else $error("write line for a tracker that is not idle");

  a_dir_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dir_take |-> ost_nxt[dir_w] == O_CMT && !wb_need_r[dir_w] && !wb_need_nxt[dir_w])
  else $error("direct write-back for a write that does not commit now, or that waits already");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_chk
    a_commit_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_valid_r[p] && commit_r[p].trk >= trk_idx_t'(RD_TRK) |->
        commit_r[p].slice == SLICE_W'(SLICE) &&
        (ost_r[WI_W'(commit_r[p].trk - trk_idx_t'(RD_TRK))] == O_OWNED ||
         ost_r[WI_W'(commit_r[p].trk - trk_idx_t'(RD_TRK))] == O_REL))
    else $error("commit or abort for a write that is not owned");
    a_rel_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_rsp_valid[p] |-> rel_out_r[WI_W'(i_rel_rsp[p].trk - trk_idx_t'(RD_TRK))])
    else $error("release answer without a request");
    a_commit_wr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid[p] |-> i_commit[p].trk >= trk_idx_t'(RD_TRK))
    else $error("commit for a read tracker");
    a_refuse_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_rsp_valid[p] && !i_rel_rsp[p].granted |->
        ost_nxt[WI_W'(i_rel_rsp[p].trk - trk_idx_t'(RD_TRK))] != O_OWNED ||
        refuse_commit_in[p])
    else $error("release refused without a commit");
  end
  a_rsp_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_wb |-> i_mwr_rsp.trk >= trk_idx_t'(RD_TRK))
  else $error("write-back response for a read tracker");
  a_cpl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(CPL_USED_W'(u_cpl.wr_ptr_r - u_cpl.rd_ptr_r)) + 32'(hs_wb) <= 32'(cpl_used_r))
  else $error("write-back completion without a kept entry");
  a_wcpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wcpl_valid && !i_wcpl_ready |=> o_wcpl_valid && $stable(
      o_wcpl
  ))
  else $error("write completion changed while stalled");
`endif

endmodule
