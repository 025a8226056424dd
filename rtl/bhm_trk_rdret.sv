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

    // memory data of this cycle
    input logic     i_mrd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input mrd_rsp_t i_mrd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // result delivered, and the pull that took it
    output logic            o_rrdy_load,
    output logic [RI_W-1:0] o_rrdy_pick,
    output logic            o_rrdy_fail,
    output logic            o_pull_take,
    output logic [RI_W-1:0] o_pull_trk,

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
    input  logic    i_rbuf_busy,

    // poison events
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_perf_refetch,
    output logic     o_busy
);

  // the one-hot grants are not needed where the index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RD_TRK-1:0] ans_grant;
  logic      [RD_TRK-1:0] place_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  // placement and waiting pulls
  logic      [RD_TRK-1:0] placed_r;
  logic      [RD_TRK-1:0] pull_wait_r;
  logic      [RD_TRK-1:0] place_req;
  logic      [  RI_W-1:0] place_pick;
  logic                   place_pick_v;
  logic                   place_load;
  logic                   pull_in;
  logic      [  RI_W-1:0] pull_r;

  // answers
  logic      [  RI_W-1:0] ans_pick;
  logic                   ans_pick_v;
  logic                   ans_load;
  axi_resp_e              ans_resp;
  logic                   ans_poison;
  logic                   ans_refetch;
  logic                   direct;
  logic      [  RI_W-1:0] direct_r;
  logic                   direct_poison;
  logic      [       1:0] pd_cred_r;
  logic                   pull_ready_r;

  // poison events
  logic                   err_push;
  logic                   err_full;
  logic                   err_empty;
  logic      [  RI_W-1:0] err_r;
  err_evt_t               err_in;

  // placement: every allocated read tracker reports its line once
  assign place_req = ~i_free & ~placed_r;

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
  // same cycle. a stale read or an error is answered by the picker instead. as with every answer,
  // a mark in the same cycle is too late for it
  always_comb begin
    direct_r = RI_W'(i_mrd_rsp.trk);
    direct_poison = i_mrd_rsp.poison != '0;
    direct = i_mrd_rsp_valid && i_mrd_rsp.trk < trk_idx_t'(RD_TRK) && i_memwait[direct_r] &&
             pull_wait_r[direct_r] && !i_stale[direct_r] &&
             i_mrd_rsp.resp == RESP_OKAY && !(direct_poison && i_poison_fatal[direct_r]) &&
             pd_cred_r != '0 && !(direct_poison && err_full);
  end

  // other answers wait until no memory data is on its way into the read buffer
  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_ans_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rrdy_pend & pull_wait_r),
      .i_advance  (ans_load),
      .o_grant    (ans_grant),
      .o_grant_idx(ans_pick),
      .o_valid    (ans_pick_v)
  );

  always_comb begin
    ans_resp    = i_resp[ans_pick];
    ans_poison  = i_poisoned[ans_pick] && i_resp[ans_pick] == RESP_OKAY;
    ans_refetch = i_ready[ans_pick] && ans_resp == RESP_OKAY && i_stale[ans_pick];
    if (ans_poison && !ans_refetch && i_poison_fatal[ans_pick]) ans_resp = RESP_SLVERR;
  end

  assign ans_load = ans_pick_v && !direct && pd_cred_r != '0 && !i_rbuf_busy &&
                    !(ans_poison && !ans_refetch && err_full);

  // the table sees an answer as the result delivered and, for a ready read, its pull taken
  assign o_rrdy_load = direct || ans_load;
  assign o_rrdy_pick = direct ? direct_r : ans_pick;
  assign o_rrdy_fail = !direct && ans_resp != RESP_OKAY;
  assign o_pull_take = direct || (ans_load && i_ready[ans_pick] && ans_resp == RESP_OKAY);
  assign o_pull_trk = o_rrdy_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r    <= '0;
      pull_wait_r <= '0;
    end else begin
      placed_r <= (placed_r & ~i_free) | (place_load ? (RD_TRK'(1) << place_pick) : '0);
      pull_wait_r <= (pull_wait_r & ~(o_rrdy_load ? (RD_TRK'(1) << o_rrdy_pick) : '0)) |
                     (pull_in ? (RD_TRK'(1) << pull_r) : '0);
    end
  end

  // poisoned read data event, logged when the line is answered with its data
  assign err_push = (direct && direct_poison) || (ans_load && ans_poison && !ans_refetch);
  assign err_r    = direct ? direct_r : ans_pick;

  always_comb begin
    err_in       = '0;
    err_in.code  = ERR_RPOISON;
    err_in.fatal = i_poison_fatal[err_r];
    err_in.src   = ESRC_SLICE;
    err_in.unit  = 2'(SLICE);
    err_in.addr  = {i_key[err_r], LINE_OFFSET_W'(0)};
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
      o_perf_refetch <= !direct && ans_load && ans_refetch;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pd.r       <= RD_TRK_W'(o_rrdy_pick);
    o_pd.port    <= i_port[o_rrdy_pick];
    o_pd.rd_idx  <= i_rd_idx[o_rrdy_pick];
    o_pd.refetch <= !direct && ans_refetch;
    o_pd.resp    <= direct ? RESP_OKAY : ans_resp;
    o_pd.direct  <= direct;
  end

  // answer credits follow the answer slots in bhm_own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_cred_r    <= 2'(PD_SLOTS);
      pull_ready_r <= 1'b0;
    end else begin
      pd_cred_r    <= pd_cred_r - 2'(direct || ans_load) + 2'(i_pd_credit);
      pull_ready_r <= 1'b1;
    end
  end

  assign o_pull_ready = pull_ready_r;
  assign o_busy = !err_empty || o_place_valid || o_pd_valid;

`ifndef SYNTHESIS
  a_pull_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_in |-> i_pull.trk < trk_idx_t'(RD_TRK) && i_pull.slice == SLICE_W'(SLICE) &&
                !i_free[pull_r] && placed_r[pull_r] && !pull_wait_r[pull_r] &&
                i_pull.rd_idx == i_rd_idx[pull_r] && i_pull.port == i_port[pull_r])
  else $error("pull of a read that is not placed, or pulled twice");
  a_answer_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ans_load |-> i_rrdy_pend[ans_pick] && pull_wait_r[ans_pick])
  else $error("pull answered before its result");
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
  a_pd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_cred_r <= 2'(PD_SLOTS))
  else $error("pull credits out of range");
`endif

endmodule
