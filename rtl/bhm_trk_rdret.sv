module bhm_trk_rdret
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter  int SLICE  = 0,
    parameter  int RD_TRK = NUM_RD_TRK,
    localparam int RI_W   = $clog2(RD_TRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read tracker fields
    input logic       [RD_TRK-1:0]               i_free,
    input logic       [RD_TRK-1:0]               i_rrdy_pend,
    input logic       [RD_TRK-1:0]               i_ready,
    input logic       [RD_TRK-1:0]               i_memwait,
    input logic       [RD_TRK-1:0]               i_stale,
    input logic       [RD_TRK-1:0]               i_poisoned,
    input logic       [RD_TRK-1:0]               i_poison_fatal,
    input axi_resp_e  [RD_TRK-1:0]               i_resp,
    input logic       [RD_TRK-1:0][  PORT_W-1:0] i_port,
    input logic       [RD_TRK-1:0][RD_IDX_W-1:0] i_rd_idx,
    input line_addr_t [RD_TRK-1:0]               i_key,

    // bytes returned by a newly allocated read
    input logic                  i_alloc_valid,
    input logic       [RI_W-1:0] i_alloc_trk,
    input byte_span_t            i_alloc_bytes,

    // memory and snoop data of this cycle, and whether the bytes its read returns are poisoned
    input  logic     i_mrd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrd_rsp_t i_mrd_rsp,
    input  snp_rsp_t i_snp_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     o_mrd_poisoned,
    output logic     o_snp_poisoned,

    // result delivered, and the pull that took it
    output logic [RD_TRK-1:0] o_rrdy_sel,
    output logic [RD_TRK-1:0] o_rrdy_fail,
    output logic [RD_TRK-1:0] o_pull_sel,
    output logic              o_direct,
    output logic [  RI_W-1:0] o_direct_trk,

    // read return
    output logic   o_place_valid,
    input  logic   i_place_ready,
    output place_t o_place,
    input  logic   i_pull_valid,
    output logic   o_pull_ready,
    input  pull_t  i_pull,

    // pull answers to bhm_own
    output logic    o_pd_valid,
    output pd_cmd_t o_pd,
    input  logic    i_pd_credit,

    // poison events
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_perf_refetch,
    output logic     o_busy
);

  localparam int CRED_W = $clog2(PD_SLOTS + 1);

  // the one-hot grants are not needed where the index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  RD_TRK-1:0] place_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    RI_W-1:0] ans_pick;
  logic       [  RD_TRK-1:0] ans_grant;

  // picked answer, registered ahead of its issue
  logic                      pick_v_r;
  logic       [    RI_W-1:0] pick_r;
  logic       [  RD_TRK-1:0] pick_hot_r;
  logic                      pick_live;
  logic                      pick_err;
  logic                      pick_free;
  logic                      pick_load;

  // placement and waiting pulls
  logic       [  RD_TRK-1:0] placed_r;
  logic       [  RD_TRK-1:0] pull_wait_r;
  logic       [  RD_TRK-1:0] place_req;
  logic       [    RI_W-1:0] place_pick;
  logic                      place_pick_v;
  logic                      place_load;
  logic                      pull_in;
  logic       [    RI_W-1:0] pull_r;

  // answers
  logic                      ans_pick_v;
  logic                      ans_load;
  logic       [  RD_TRK-1:0] ans_req;
  logic       [  RD_TRK-1:0] ans_okay;
  logic       [  RD_TRK-1:0] ans_refetch;
  logic       [  RD_TRK-1:0] ans_err;
  logic                      ans_refetch_any;
  logic                      ans_err_any;
  axi_resp_e                 ans_resp;
  logic       [         1:0] ans_resp_bits;
  logic       [  PORT_W-1:0] sel_port;
  logic       [RD_IDX_W-1:0] sel_rd_idx;
  logic       [  RD_TRK-1:0] sel;
  logic                      rrdy_load;
  logic       [  RD_TRK-1:0] direct_onehot;
  logic                      direct;
  logic       [    RI_W-1:0] direct_r;
  logic                      direct_clean;
  logic       [  CRED_W-1:0] pd_cred_r;
  logic                      pull_ready_r;

  // poison events
  logic                      err_push;
  logic                      err_full;
  logic                      err_empty;
  err_evt_t                  err_in;

  // returned bytes
  byte_span_t                bytes_r         [RD_TRK];
  byte_span_t                mrd_bytes;
  byte_span_t                snp_bytes;

  // poison counts only in the bytes the read returns. a write tracker's index reads some read's
  // span, and the table ignores the result for it
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) bytes_r[i_alloc_trk] <= i_alloc_bytes;
  end

  assign mrd_bytes      = bytes_r[RI_W'(i_mrd_rsp.trk)];
  assign snp_bytes      = bytes_r[RI_W'(i_snp_rsp.trk)];
  assign o_mrd_poisoned = (i_mrd_rsp.poison & span_mask(mrd_bytes)) != '0;
  assign o_snp_poisoned = (i_snp_rsp.poison & span_mask(snp_bytes)) != '0;

  // placement: every allocated read tracker reports its line once
  assign place_req      = ~i_free & ~placed_r;

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_place_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (place_req),
      .i_advance  (place_load),
      .o_grant    (place_grant),
      .o_grant_idx(place_pick),
      .o_valid    (place_pick_v)
  );

  assign place_load = place_pick_v && (!o_place_valid || i_place_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_place_valid <= 1'b0;
    end else begin
      if (place_load) o_place_valid <= 1'b1;
      else if (i_place_ready) o_place_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_load) begin
      o_place.port   <= i_port[place_pick];
      o_place.rd_idx <= i_rd_idx[place_pick];
      o_place.slice  <= SLICE_W'(SLICE);
      o_place.trk    <= trk_idx_t'(place_pick);
    end
  end

  // a pull only marks its tracker, so one is taken every cycle
  assign pull_in = i_pull_valid && o_pull_ready;
  assign pull_r  = RI_W'(i_pull.trk);

  // a pull that waits when the memory data of its read arrives is answered from that data in the
  // same cycle. a stale read, an error or a line with any poison mark is answered by the picker
  // instead, from the table's poison bit of the returned bytes, which keeps the span lookup out of
  // this path. as with every answer, a mark in the same cycle is too late for it
  always_comb begin
    direct_r = RI_W'(i_mrd_rsp.trk);
    direct_clean = i_mrd_rsp.poison == '0;
    direct = i_mrd_rsp_valid && i_mrd_rsp.trk < trk_idx_t'(RD_TRK) && i_memwait[direct_r] &&
             pull_wait_r[direct_r] && !i_stale[direct_r] &&
             i_mrd_rsp.resp == RESP_OKAY && direct_clean && pd_cred_r != '0;
  end

  // other answers are picked one cycle ahead of their issue, which keeps the round-robin pick off
  // the path back into the table. the read in the pick register is masked from the next pick,
  // and the issue reads the tracker's fields again, so a mark or an early refetch in between is
  // seen. a poisoned read stands back while the error queue is full
  assign ans_req = i_rrdy_pend & pull_wait_r & ~(pick_v_r ? pick_hot_r : '0) &
                   ~(err_full ? ans_err : '0);

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_ans_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ans_req),
      .i_advance  (pick_load),
      .o_grant    (ans_grant),
      .o_grant_idx(ans_pick),
      .o_valid    (ans_pick_v)
  );

  // answer of every read worked out ahead of the issue, so the pick only selects
  always_comb begin
    for (int i = 0; i < RD_TRK; i++) begin
      ans_refetch[i] = i_ready[i] && i_resp[i] == RESP_OKAY && i_stale[i];
      ans_err[i]     = i_poisoned[i] && i_resp[i] == RESP_OKAY && !ans_refetch[i];
      ans_okay[i]    = i_resp[i] == RESP_OKAY && !(ans_err[i] && i_poison_fatal[i]);
    end
  end

  always_comb begin
    ans_refetch_any = (pick_hot_r & ans_refetch) != '0;
    ans_err_any     = (pick_hot_r & ans_err) != '0;
    ans_resp_bits   = '0;
    for (int i = 0; i < RD_TRK; i++) begin
      ans_resp_bits |= !pick_hot_r[i] ? 2'b00 :
                       ans_err[i] && i_poison_fatal[i] ? 2'(RESP_SLVERR) : 2'(i_resp[i]);
    end
    ans_resp = axi_resp_e'(ans_resp_bits);
  end

  // a direct answer goes first, because its data is there in this cycle only
  assign pick_live = pick_v_r && (pick_hot_r & i_rrdy_pend & pull_wait_r) != '0;
  assign pick_err  = ans_err_any;
  assign ans_load  = pick_live && !direct && pd_cred_r != '0 && !(pick_err && err_full);
  assign pick_free = !pick_v_r || ans_load || !pick_live || (pick_err && err_full);
  assign pick_load = pick_free && ans_pick_v;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_v_r <= 1'b0;
    end else if (pick_free) begin
      pick_v_r <= ans_pick_v;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_r     <= ans_pick;
      pick_hot_r <= ans_grant;
    end
  end

  // the table sees an answer as the result delivered and, for a ready read, its pull taken
  always_comb begin
    direct_onehot           = '0;
    direct_onehot[direct_r] = 1'b1;
  end

  assign sel          = direct ? direct_onehot : pick_hot_r;
  assign rrdy_load    = direct || ans_load;
  assign o_rrdy_sel   = rrdy_load ? sel : '0;
  assign o_rrdy_fail  = direct ? '0 : o_rrdy_sel & ~ans_okay;
  assign o_pull_sel   = direct ? direct_onehot : ans_load ? pick_hot_r & i_ready & ans_okay : '0;
  assign o_direct     = direct;
  assign o_direct_trk = direct_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r    <= '0;
      pull_wait_r <= '0;
    end else begin
      placed_r <= (placed_r & ~i_free) | (place_load ? (RD_TRK'(1) << place_pick) : '0);
      pull_wait_r <= (pull_wait_r & ~o_rrdy_sel) | (pull_in ? (RD_TRK'(1) << pull_r) : '0);
    end
  end

  // poisoned read data event, logged when the line is answered by the picker
  assign err_push = ans_load && ans_err_any;

  always_comb begin
    err_in       = '0;
    err_in.code  = ERR_RPOISON;
    err_in.fatal = (pick_hot_r & i_poison_fatal) != '0;
    err_in.src   = ESRC_SLICE;
    err_in.unit  = 2'(SLICE);
    for (int i = 0; i < RD_TRK; i++) begin
      err_in.addr |= pick_hot_r[i] ? {i_key[i], LINE_OFFSET_W'(0)} : '0;
    end
  end

  // fields of the answered read
  always_comb begin
    sel_port   = '0;
    sel_rd_idx = '0;
    for (int i = 0; i < RD_TRK; i++) begin
      sel_port |= sel[i] ? i_port[i] : '0;
      sel_rd_idx |= sel[i] ? i_rd_idx[i] : '0;
    end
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

  // pull answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pd_valid     <= 1'b0;
      o_perf_refetch <= 1'b0;
    end else begin
      o_pd_valid     <= direct || ans_load;
      o_perf_refetch <= !direct && ans_load && ans_refetch_any;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pd.r       <= RD_TRK_W'(direct ? direct_r : pick_r);
    o_pd.port    <= sel_port;
    o_pd.rd_idx  <= sel_rd_idx;
    o_pd.refetch <= !direct && ans_refetch_any;
    o_pd.resp    <= direct ? RESP_OKAY : ans_resp;
    o_pd.direct  <= direct;
  end

  // answer credits follow the answer slots in bhm_own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_cred_r    <= CRED_W'(PD_SLOTS);
      pull_ready_r <= 1'b0;
    end else begin
      pd_cred_r    <= pd_cred_r - CRED_W'(direct || ans_load) + CRED_W'(i_pd_credit);
      pull_ready_r <= 1'b1;
    end
  end

  assign o_pull_ready = pull_ready_r;
  assign o_busy = !err_empty || o_place_valid || o_pd_valid || pick_v_r;

`ifndef SYNTHESIS
  a_pull_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_in |-> i_pull.trk < trk_idx_t'(RD_TRK) && i_pull.slice == SLICE_W'(SLICE) &&
                !i_free[pull_r] && placed_r[pull_r] && !pull_wait_r[pull_r] &&
                i_pull.rd_idx == i_rd_idx[pull_r] && i_pull.port == i_port[pull_r])
  else $error("pull of a read that is not placed, or pulled twice");
  a_answer_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_load |-> $onehot(
      pick_hot_r
  ) && (pick_hot_r & i_rrdy_pend & pull_wait_r) != '0)
  else $error("pull answered before its result");
  a_pick_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_v_r |-> pick_hot_r[pick_r])
  else $error("picked answer index differs from its grant");
  a_pick_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct && pick_live |-> pick_r != direct_r)
  else $error("one read answered directly and from the pick");
  axi_resp_e ans_resp_chk;

  always_comb begin
    ans_resp_chk = i_resp[pick_r];
    if (i_poisoned[pick_r] && i_resp[pick_r] == RESP_OKAY && !ans_refetch[pick_r] &&
        i_poison_fatal[pick_r]) begin
      ans_resp_chk = RESP_SLVERR;
    end
  end

  a_answer_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_pick_v |-> $onehot(
      ans_grant
  ) && ans_grant[ans_pick])
  else $error("answer grant differs from its index");
  a_answer_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ans_load |-> ans_resp == ans_resp_chk)
  else $error("answer fields selected from the wrong read");
  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full)
  else $error("poison record pushed into a full error queue");
  a_fail_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rrdy_fail & ~o_rrdy_sel) == '0)
  else $error("fail flag of a read that is not answered");
  a_refetch_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pd_valid && o_pd.refetch |-> o_pd.resp == RESP_OKAY && !o_pd.direct)
  else $error("refetch answer with an error code");
  a_place_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_place_valid && !i_place_ready |=> o_place_valid && $stable(
      o_place
  ))
  else $error("placement report changed while stalled");
  a_span_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> i_alloc_bytes.lo <= i_alloc_bytes.hi)
  else $error("read allocated with an empty byte span");
  a_pd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_cred_r <= CRED_W'(PD_SLOTS))
  else $error("pull credits out of range");
`endif

endmodule
