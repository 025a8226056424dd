module bhm_trk_srch
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK,
    localparam int NT = RD_TRK + WR_TRK,
    localparam int IDX_W = $clog2(NT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // inbound snoop lookups
    input  logic                         i_ilk_valid,
    output logic                         o_ilk_ready,
    input  ilk_req_t                     i_ilk,
    output logic                         o_ilk_rsp_valid,
    output ilk_rsp_t                     o_ilk_rsp,
    input  logic       [INSNP_DEPTH-1:0] i_isnp_busy,
    input  line_addr_t [INSNP_DEPTH-1:0] i_isnp_addr,

    // search requests of the table
    input logic       [NT-1:0]              i_elect_pend,
    input logic       [NT-1:0]              i_mark_pend,
    input logic       [NT-1:0]              i_ychk_req,
    input logic       [NT-1:0]              i_wake_req,
    input logic       [NT-1:0][INSNP_W-1:0] i_iwait_entry,
    input isnp_type_e [NT-1:0]              i_iwait_kind,
    input line_addr_t [NT-1:0]              i_keys,
    input logic       [NT-1:0][STAMP_W-1:0] i_stamps,

    // state classes
    input logic [    NT-1:0] i_tok,
    input logic [    NT-1:0] i_hov,
    input logic [    NT-1:0] i_wait,
    input logic [    NT-1:0] i_own,
    input logic [    NT-1:0] i_owning,
    input logic [RD_TRK-1:0] i_fetched,
    input logic [RD_TRK-1:0] i_ahead,
    input logic [    NT-1:0] i_miss_cls,
    input logic [    NT-1:0] i_holdw,
    input logic [    NT-1:0] i_first,
    input logic [    NT-1:0] i_hold,
    input logic [    NT-1:0] i_ahead_rd,

    // cam snoop port
    output logic                   o_p1_valid,
    output line_addr_t             o_p1_addr,
    output logic                   o_p1_wake,
    output logic       [IDX_W-1:0] o_p1_idx,
    input  logic       [   NT-1:0] i_snp_match,

    // requests taken
    output logic [NT-1:0] o_take_sel,
    output logic [NT-1:0] o_ychk_sel,
    output logic [NT-1:0] o_mark_sel,
    output logic [NT-1:0] o_wake_sel,

    // stage two
    output logic                     o_p2_insnp,
    output logic                     o_p2_mark,
    output logic       [  IDX_W-1:0] o_p2_idx,
    output logic       [INSNP_W-1:0] o_p2_entry,
    output isnp_type_e               o_p2_kind,
    output logic       [     NT-1:0] o_p2_hold,
    output logic       [ RD_TRK-1:0] o_stale_set,
    output logic       [     NT-1:0] o_iwait_set,
    output logic       [ WR_TRK-1:0] o_yield,

    // election result
    output logic             o_e_valid,
    output logic [IDX_W-1:0] o_e_holder,
    output logic             o_e_win_valid,
    output logic [IDX_W-1:0] o_e_win,
    output logic [   NT-1:0] o_e_line,
    output logic             o_e_ibusy,
    output logic             o_busy
);

  typedef enum logic [1:0] {
    P2_ELECT = 2'd0,
    P2_YCHK  = 2'd1,
    P2_MARK  = 2'd2,
    P2_INSNP = 2'd3
  } p2_op_e;

  logic [NT-1:0] p2_grant;
  logic [NT-1:0] yc_grant;
  logic [NT-1:0] mk_grant;
  logic [NT-1:0] wk_grant;
  logic [NT-1:0] vec_grant;
  logic [NT-1:0] p0_sel;
  line_addr_t p0_key;
  logic [INSNP_W-1:0] wake_entry;
  isnp_type_e wake_kind;
  logic [IDX_W-1:0] p2_pick, p2_hi, yc_pick, mk_pick, wk_pick;
  logic p2_pick_v, p2_hi_v, yc_pick_v, mk_pick_v, wk_pick_v;
  logic p0_take_vec, p0_take_ilk, p0_take_wake, p0_take_mark;

  logic ilk_empty, ilk_full, ilk_pop, ilk_q_empty;
  ilk_req_t ilk_head, ilk_q_head;

  logic p1_v_r, p2_v_r;
  p2_op_e p1_op_r, p2_op_r;
  logic [IDX_W-1:0] p1_idx_r, p2_idx_r;
  logic [INSNP_W-1:0] p1_entry_r, p2_entry_r;
  isnp_type_e p1_kind_r, p2_kind_r;
  line_addr_t p1_addr_r;
  logic p2_toggle_r;
  logic p1_wake_r;

  logic [NT-1:0] p2_hold;
  logic [NT-1:0] p2_onehot_idx;
  logic [IDX_W-1:0] p2_hold_idx;
  ilk_res_e p2_res;
  logic [RD_TRK-1:0] stale_set;
  logic [NT-1:0] iwait_set;
  logic [WR_TRK-1:0] yield_nxt;
  logic ilk_rsp_v_nxt;
  ilk_rsp_t ilk_rsp_nxt;

  logic e_in_v_r;
  logic [IDX_W-1:0] e_in_h_r;
  logic [NT-1:0] e_in_cand_r;
  logic [NT-1:0] e_in_line_r;
  logic [NT-1:0] e_in_first_r;
  logic [NT-1:0] e_in_low_r;
  line_addr_t p2_addr_r;
  line_addr_t e_in_addr_r;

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

  bhm_rr_arb #(
      .N(NT)
  ) u_p2_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_elect_pend),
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
      .i_req      (i_ychk_req),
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
      .i_req      (i_mark_pend),
      .i_advance  (p0_take_mark),
      .o_grant    (mk_grant),
      .o_grant_idx(mk_pick),
      .o_valid    (mk_pick_v)
  );

  bhm_rr_arb #(
      .N(NT)
  ) u_wake_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_wake_req),
      .i_advance  (p0_take_wake),
      .o_grant    (wk_grant),
      .o_grant_idx(wk_pick),
      .o_valid    (wk_pick_v)
  );

  assign p2_pick_v = p2_hi_v || yc_pick_v;
  assign p2_pick   = p2_hi_v ? p2_hi : yc_pick;
  assign vec_grant = p2_hi_v ? p2_grant : yc_grant;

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

  // tracker taken, one-hot, and its line
  assign o_take_sel = p0_take_vec ? vec_grant : '0;
  assign o_ychk_sel = p0_take_vec && !p2_hi_v ? yc_grant : '0;
  assign o_mark_sel = p0_take_mark ? mk_grant : '0;
  assign o_wake_sel = p0_take_wake ? wk_grant : '0;
  assign p0_sel     = o_take_sel | o_mark_sel | o_wake_sel;

  always_comb begin
    p0_key     = '0;
    wake_entry = '0;
    wake_kind  = isnp_type_e'(0);
    for (int i = 0; i < NT; i++) begin
      p0_key |= p0_sel[i] ? i_keys[i] : '0;
      wake_entry |= wk_grant[i] ? i_iwait_entry[i] : '0;
      wake_kind = isnp_type_e'(wake_kind | (wk_grant[i] ? i_iwait_kind[i] : isnp_type_e'(0)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (p0_take_mark) begin
      p1_op_r  <= P2_MARK;
      p1_idx_r <= mk_pick;
    end else if (p0_take_vec) begin
      // an election request wins over a yield check, so the op follows the request kind
      p1_op_r  <= p2_hi_v ? P2_ELECT : P2_YCHK;
      p1_idx_r <= p2_pick;
    end else if (p0_take_wake) begin
      p1_op_r  <= P2_INSNP;
      p1_idx_r <= wk_pick;
    end else begin
      p1_op_r  <= P2_INSNP;
      p1_idx_r <= '0;
    end
    p1_addr_r  <= p0_take_mark || p0_take_vec || p0_take_wake ? p0_key : ilk_head.addr;
    p1_entry_r <= p0_take_wake ? wake_entry : ilk_head.entry;
    p1_kind_r  <= p0_take_wake ? wake_kind : ilk_head.kind;
    p2_op_r    <= p1_op_r;
    p2_addr_r  <= p1_addr_r;
    p2_idx_r   <= p1_idx_r;
    p2_entry_r <= p1_entry_r;
    p2_kind_r  <= p1_kind_r;
  end

  // stage two of the snoop search port
  always_comb begin
    p2_hold = i_snp_match & i_tok;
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
    end else if ((p2_hold & i_miss_cls) != '0) begin
      p2_res = ILK_MISS;
    end else if ((p2_hold & i_holdw) != '0) begin
      p2_res = ILK_HOLD;
    end else begin
      p2_res = ILK_WAIT;
    end

    stale_set = '0;
    iwait_set = '0;
    yield_nxt = '0;
    if (p2_v_r && p2_op_r == P2_MARK && i_owning[p2_idx_r]) begin
      stale_set = i_snp_match[RD_TRK-1:0] & i_ahead;
    end
    if (p2_v_r && p2_op_r == P2_INSNP) begin
      if (p2_kind_r == ISNP_INVALIDATE) stale_set = i_snp_match[RD_TRK-1:0] & i_fetched;
      if (p2_res == ILK_WAIT) iwait_set = p2_hold;
    end
    // a commit head never yields to a read
    if (p2_v_r && p2_op_r == P2_YCHK) begin
      for (int w = 0; w < WR_TRK; w++) begin
        yield_nxt[w] = p2_hold[RD_TRK+w] && i_own[RD_TRK+w] && !i_hov[RD_TRK+w] &&
                       !p2_onehot_idx[RD_TRK+w] &&
                       !(p2_idx_r < IDX_W'(RD_TRK) && i_first[RD_TRK+w]);
      end
    end

    ilk_rsp_v_nxt      = p2_v_r && p2_op_r == P2_INSNP;
    ilk_rsp_nxt.entry  = p2_entry_r;
    ilk_rsp_nxt.res    = p2_res;
    ilk_rsp_nxt.owning = (p2_hold & i_owning) != '0;
    ilk_rsp_nxt.w      = WR_TRK_W'(p2_hold_idx - IDX_W'(RD_TRK));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_yield         <= '0;
      o_ilk_rsp_valid <= 1'b0;
    end else begin
      o_yield         <= yield_nxt;
      o_ilk_rsp_valid <= ilk_rsp_v_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ilk_rsp <= ilk_rsp_nxt;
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
    e_in_cand_r  <= i_snp_match & i_wait & (~i_tok | p2_onehot_idx);
    e_in_first_r <= i_first;
    // on a held line, reads ahead of their ordering point would end the hold with their SR, so
    // they rank below every other waiter
    e_in_low_r   <= i_hold[p2_idx_r] ? i_ahead_rd : '0;
    e_in_line_r  <= i_snp_match;
    e_in_addr_r  <= p2_addr_r;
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
      .i_low      (e_in_low_r),
      .i_stamp    (i_stamps),
      .i_line     (e_in_line_r),
      .i_addr     (e_in_addr_r),
      .i_isnp_busy(i_isnp_busy),
      .i_isnp_addr(i_isnp_addr),
      .o_valid    (o_e_valid),
      .o_holder   (o_e_holder),
      .o_win_valid(o_e_win_valid),
      .o_win      (o_e_win),
      .o_line     (o_e_line),
      .o_ibusy    (o_e_ibusy)
  );

  assign o_p1_valid = p1_v_r;
  assign o_p1_addr = p1_addr_r;
  assign o_p1_wake = p1_wake_r;
  assign o_p1_idx = p1_idx_r;
  assign o_p2_insnp = p2_v_r && p2_op_r == P2_INSNP;
  assign o_p2_mark = p2_v_r && p2_op_r == P2_MARK;
  assign o_p2_idx = p2_idx_r;
  assign o_p2_entry = p2_entry_r;
  assign o_p2_kind = p2_kind_r;
  assign o_p2_hold = p2_hold;
  assign o_stale_set = stale_set;
  assign o_iwait_set = iwait_set;
  assign o_busy = p1_v_r || p2_v_r || e_in_v_r || !ilk_empty;

`ifndef SYNTHESIS
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(p0_sel))
  else $error("search port took two trackers in one cycle");
  a_take_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p0_take_vec |-> i_elect_pend[p2_pick] == p2_hi_v)
  else $error("election and yield check requests confused");
  a_ilk_rsp_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_v_r && p2_op_r == P2_INSNP |-> $onehot0(
      p2_hold
  ))
  else $error("inbound snoop found two active trackers on one line");
`endif

endmodule
