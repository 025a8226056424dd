module bhm_trk_adm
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

    // request queue heads
    input  logic   [NUM_PORTS-1:0] i_wq_valid,
    input  wline_t [NUM_PORTS-1:0] i_wq,
    output logic   [NUM_PORTS-1:0] o_wq_pop,
    input  logic   [NUM_PORTS-1:0] i_rq_valid,
    input  rline_t [NUM_PORTS-1:0] i_rq,
    output logic   [NUM_PORTS-1:0] o_rq_pop,

    // table state
    input logic       [RD_TRK-1:0] i_rejoin_pend,
    input logic       [    NT-1:0] i_free,
    input logic       [    NT-1:0] i_alloc,
    input logic       [    NT-1:0] i_wait,
    input logic       [    NT-1:0] i_tok,
    input logic       [    NT-1:0] i_hov,
    input logic       [    NT-1:0] i_iwait,
    input line_addr_t [    NT-1:0] i_keys,

    // trackers returned to the pool
    input logic              i_rd_free,
    input logic [PORT_W-1:0] i_rd_free_port,
    input logic              i_rd_back,
    input logic [  RI_W-1:0] i_rd_back_trk,
    input logic              i_wr_free,
    input logic [PORT_W-1:0] i_wr_free_port,

    // woken inbound snoop in stage one of the search port
    input logic             i_p1_wake,
    input logic [IDX_W-1:0] i_p1_idx,

    // allocation and rejoin
    output logic                     o_s0_new,
    output logic                     o_s0_new_wr,
    output logic       [ PORT_W-1:0] o_s0_port,
    output logic       [ RD_TRK-1:0] o_rj_sel,
    output trk_alloc_t               o_alloc,
    output logic       [  IDX_W-1:0] o_alloc_idx,
    output line_addr_t               o_alloc_addr,
    output logic       [   RI_W-1:0] o_nf_rd,
    output logic       [   WI_W-1:0] o_nf_wr,
    output logic       [STAMP_W-1:0] o_stamp,

    // cam request port
    output logic                o_s1_valid,
    output line_addr_t          o_s1_addr,
    input  logic       [NT-1:0] i_req_match,

    // stage two
    output logic             o_s2_valid,
    output logic [IDX_W-1:0] o_s2_idx,
    output logic [   NT-1:0] o_s2_onehot,
    output logic             o_s2_valid_new,
    output logic             o_s2_valid_rejoin,
    output logic             o_s2_repend,
    output logic             o_s2_activate,
    output logic             o_s2_defer,
    output logic [   NT-1:0] o_waiters_set,
    output logic [   NT-1:0] o_joined_set,

    // write line to the buffers
    output logic      o_wa_valid,
    output wr_alloc_t o_wa,
    output logic      o_busy
);

  localparam int AQ = 2 * NUM_PORTS;

  // the one-hot grant is not needed where the index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AQ-1:0] arb_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RD_TRK-1:0] rj_grant;
  line_addr_t rj_key;
  logic [AQ-1:0] arb_req;
  logic [$clog2(AQ)-1:0] arb_idx;
  logic arb_valid;
  logic [RI_W-1:0] rj_idx_w;
  logic rj_valid;
  logic s0_rejoin, s0_new, s0_new_wr;
  logic [PORT_W-1:0] s0_port;

  logic [NUM_PORTS-1:0] can_rd_r, can_wr_r;
  logic [RI_W-1:0] nf_rd_r;
  logic [WI_W-1:0] nf_wr_r;
  logic [RI_W-1:0] nf_rd_nxt;
  logic [WI_W-1:0] nf_wr_nxt;
  logic nf_rd_v_nxt;
  logic nf_wr_v_nxt;
  logic [STAMP_W-1:0] stamp_ctr_r;
  logic [NUM_PORTS-1:0] rq_pop_r, wq_pop_r;

  logic [IDX_W-1:0] cam_wr_idx;
  line_addr_t cam_wr_addr;

  logic s1_v_r, s2_v_r;
  logic s1_new_r, s2_new_r;
  logic [IDX_W-1:0] s1_idx_r, s2_idx_r;
  line_addr_t s1_addr_r;

  logic [NT-1:0] req_match;
  logic [NT-1:0] tok_r;
  logic [NT-1:0] s2_hold;
  logic [NT-1:0] s2_onehot;
  logic s2_valid_new;
  logic s2_valid_rejoin;
  logic s2_repend;
  logic s2_activate;
  logic s2_defer;
  logic [NT-1:0] waiters_set;
  logic [NT-1:0] joined_set;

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
      .i_req      (i_rejoin_pend),
      .i_advance  (s0_rejoin),
      .o_grant    (rj_grant),
      .o_grant_idx(rj_idx_w),
      .o_valid    (rj_valid)
  );

  assign s0_rejoin = rj_valid;
  assign s0_new    = !rj_valid && arb_valid;
  assign s0_new_wr = arb_idx >= $clog2(AQ)'(NUM_PORTS);
  assign s0_port   = PORT_W'(arb_idx);

  // table fields of the request taken
  always_comb begin
    o_alloc              = '0;
    o_alloc.rd_idx       = i_rq[s0_port].rd_idx;
    o_alloc.point        = i_rq[s0_port].point;
    o_alloc.spec         = i_rq[s0_port].spec;
    o_alloc.poison_fatal = i_rq[s0_port].poison_fatal;
    o_alloc.stale        = i_rq[s0_port].stale;
    o_alloc.seq          = i_wq[s0_port].seq;
    o_alloc.full         = &i_wq[s0_port].strb;
    if (s0_new_wr) begin
      o_alloc.snoop   = i_wq[s0_port].snoop;
      o_alloc.timeout = i_wq[s0_port].timeout;
    end else begin
      o_alloc.snoop   = i_rq[s0_port].snoop;
      o_alloc.timeout = i_rq[s0_port].timeout;
    end
  end

  // allocation accounting
  bhm_trk_quota #(
      .TOTAL  (RD_TRK),
      .RESERVE(RD_TRK_RSV),
      .CAP    (RD_TRK_CAP)
  ) u_rd_quota (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (s0_new && !s0_new_wr),
      .i_take_port(s0_port),
      .i_give     (i_rd_free),
      .i_give_port(i_rd_free_port),
      .i_avail    (nf_rd_v_nxt),
      .o_can      (can_rd_r)
  );

  bhm_trk_quota #(
      .TOTAL  (WR_TRK),
      .RESERVE(WR_TRK_RSV),
      .CAP    (WR_TRK_CAP)
  ) u_wr_quota (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (s0_new && s0_new_wr),
      .i_take_port(s0_port),
      .i_give     (i_wr_free),
      .i_give_port(i_wr_free_port),
      .i_avail    (nf_wr_v_nxt),
      .o_can      (can_wr_r)
  );

  // next free trackers, excluding the one taken this cycle
  always_comb begin
    nf_rd_nxt   = '0;
    nf_wr_nxt   = '0;
    nf_rd_v_nxt = 1'b0;
    nf_wr_v_nxt = 1'b0;
    for (int i = RD_TRK - 1; i >= 0; i--) begin
      if (i_free[i] && !(s0_new && !s0_new_wr && nf_rd_r == RI_W'(i))) begin
        nf_rd_nxt   = RI_W'(i);
        nf_rd_v_nxt = 1'b1;
      end
    end
    // a read returned at its answer is offered when no other is free, so the port waiting for it
    // takes it in the next cycle
    if (!nf_rd_v_nxt && i_rd_back) begin
      nf_rd_nxt   = i_rd_back_trk;
      nf_rd_v_nxt = 1'b1;
    end
    for (int w = WR_TRK - 1; w >= 0; w--) begin
      if (i_free[RD_TRK+w] && !(s0_new && s0_new_wr && nf_wr_r == WI_W'(w))) begin
        nf_wr_nxt   = WI_W'(w);
        nf_wr_v_nxt = 1'b1;
      end
    end
  end

  // cam key written at arbitration, so the request behind sees it
  always_comb begin
    cam_wr_idx  = s0_new_wr ? IDX_W'(RD_TRK + int'(nf_wr_r)) : IDX_W'(nf_rd_r);
    cam_wr_addr = s0_new_wr ? i_wq[s0_port].addr : i_rq[s0_port].addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nf_rd_r     <= '0;
      nf_wr_r     <= '0;
      stamp_ctr_r <= '0;
      rq_pop_r    <= '0;
      wq_pop_r    <= '0;
    end else begin
      nf_rd_r     <= nf_rd_nxt;
      nf_wr_r     <= nf_wr_nxt;
      stamp_ctr_r <= stamp_ctr_r + STAMP_W'(s0_new);
      rq_pop_r    <= '0;
      wq_pop_r    <= '0;
      if (s0_new && !s0_new_wr) rq_pop_r[s0_port] <= 1'b1;
      if (s0_new && s0_new_wr) wq_pop_r[s0_port] <= 1'b1;
    end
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

  always_comb begin
    rj_key = '0;
    for (int i = 0; i < RD_TRK; i++) rj_key |= rj_grant[i] ? i_keys[i] : '0;
  end

  always_ff @(posedge i_clk) begin
    s1_new_r  <= s0_new;
    s1_idx_r  <= s0_rejoin ? IDX_W'(rj_idx_w) : cam_wr_idx;
    s1_addr_r <= s0_rejoin ? rj_key : cam_wr_addr;
    s2_new_r  <= s1_new_r;
    s2_idx_r  <= s1_idx_r;
  end

  // stage two of the request port
  assign req_match = i_req_match;
  assign tok_r = i_tok;

  always_comb begin
    s2_onehot           = '0;
    s2_onehot[s2_idx_r] = 1'b1;
    s2_hold             = req_match & tok_r & ~s2_onehot;
    s2_valid_new        = s2_v_r && s2_new_r && i_alloc[s2_idx_r];
    s2_valid_rejoin     = s2_v_r && !s2_new_r && i_wait[s2_idx_r] && !i_tok[s2_idx_r];
    s2_repend           = s2_v_r && !s2_new_r && i_wait[s2_idx_r] && i_tok[s2_idx_r];
    s2_activate         = (s2_valid_new || s2_valid_rejoin) && s2_hold == '0;
    waiters_set         = '0;
    joined_set          = '0;
    if (s2_valid_new || s2_valid_rejoin) begin
      waiters_set = s2_hold;
      joined_set  = s2_hold & i_hov;
    end

    // an inbound snoop woken on this line has not looked it up again yet
    s2_defer = (i_req_match & i_iwait) != '0 || (i_p1_wake && i_req_match[i_p1_idx]);
  end

  // write line to the buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wa_valid <= 1'b0;
    end else begin
      o_wa_valid <= s0_new && s0_new_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wa.w      <= WR_TRK_W'(nf_wr_r);
    o_wa.port   <= s0_port;
    o_wa.seq    <= i_wq[s0_port].seq;
    o_wa.addr   <= i_wq[s0_port].addr;
    o_wa.snoop  <= i_wq[s0_port].snoop;
    o_wa.poison <= i_wq[s0_port].poison;
    o_wa.full   <= &i_wq[s0_port].strb;
    o_wa.strb   <= i_wq[s0_port].strb;
    o_wa.data   <= i_wq[s0_port].data;
  end

  assign o_s0_new = s0_new;
  assign o_s0_new_wr = s0_new_wr;
  assign o_s0_port = s0_port;
  assign o_rj_sel = rj_grant;
  assign o_alloc_idx = cam_wr_idx;
  assign o_alloc_addr = cam_wr_addr;
  assign o_nf_rd = nf_rd_r;
  assign o_nf_wr = nf_wr_r;
  assign o_stamp = stamp_ctr_r;
  assign o_s1_valid = s1_v_r;
  assign o_s1_addr = s1_addr_r;
  assign o_s2_valid = s2_v_r;
  assign o_s2_idx = s2_idx_r;
  assign o_s2_onehot = s2_onehot;
  assign o_s2_valid_new = s2_valid_new;
  assign o_s2_valid_rejoin = s2_valid_rejoin;
  assign o_s2_repend = s2_repend;
  assign o_s2_activate = s2_activate;
  assign o_s2_defer = s2_defer;
  assign o_waiters_set = waiters_set;
  assign o_joined_set = joined_set;
  assign o_busy = s1_v_r || s2_v_r || o_wa_valid;

`ifndef SYNTHESIS
  a_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_v_r |-> $onehot0(s2_hold))
  else $error("two active trackers on one line");
  a_pop_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_new |-> (s0_new_wr ? i_wq_valid[s0_port] : i_rq_valid[s0_port]))
  else $error("allocation from an empty queue head");
`endif

endmodule
