module bhm_trk_quota_fv
  import bhm_pkg::*;
#(
    // the read or the write tracker counts of the package, unless given
    parameter bit READ    = 1'b0,
    parameter int TOTAL   = READ ? NUM_RD_TRK : NUM_WR_TRK,
    parameter int RESERVE = READ ? RD_TRK_RSV : WR_TRK_RSV,
    parameter int CAP     = READ ? RD_TRK_CAP : WR_TRK_CAP,
    parameter int STIM_W  = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int CNT_W = 8;

  logic                 take;
  logic [   PORT_W-1:0] take_port;
  logic                 give;
  logic [   PORT_W-1:0] give_port;
  logic                 avail;
  logic [NUM_PORTS-1:0] can;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // tracker table: a port takes a tracker only when admitted and returns only one it holds
  logic [NUM_PORTS-1:0][CNT_W-1:0] held_r;
  logic [NUM_PORTS-1:0][CNT_W-1:0] held_nxt;
  logic [    CNT_W-1:0]            free_r;

  assign take_port = i_stim[1+:PORT_W];
  assign give_port = i_stim[4+:PORT_W];
  assign take      = i_stim[0] && can[take_port];
  assign give      = i_stim[3] && held_r[give_port] != '0;
  assign avail     = free_r != CNT_W'(take);

  bhm_trk_quota #(
      .TOTAL  (TOTAL),
      .RESERVE(RESERVE),
      .CAP    (CAP)
  ) u_quota (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (take),
      .i_take_port(take_port),
      .i_give     (give),
      .i_give_port(give_port),
      .i_avail    (avail),
      .o_can      (can)
  );

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_nxt[p] = held_r[p] + CNT_W'(take && take_port == PORT_W'(p)) -
                    CNT_W'(give && give_port == PORT_W'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      free_r <= CNT_W'(TOTAL);
    end else begin
      held_r <= held_nxt;
      free_r <= free_r - CNT_W'(take) + CNT_W'(give);
    end
  end

  // reserve still owed to ports below it
  logic [CNT_W-1:0] owed;
  logic [     31:0] held_sum;

  always_comb begin
    owed     = '0;
    held_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_sum += 32'(held_r[p]);
      if (held_r[p] < CNT_W'(RESERVE)) owed += CNT_W'(RESERVE) - held_r[p];
    end
  end

  // reserve owed to the other ports, and the quota's own counters
  logic [NUM_PORTS-1:0][CNT_W-1:0] owed_others;
  logic [    CNT_W-1:0]            count_tap   [NUM_PORTS];
  logic [    CNT_W-1:0]            others_tap  [NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      owed_others[p] = owed;
      if (held_r[p] < CNT_W'(RESERVE)) owed_others[p] -= CNT_W'(RESERVE) - held_r[p];
    end
  end
  assign count_tap  = u_quota.count_r;
  assign others_tap = u_quota.others_r;

  // admission rule worked out on the table of the next cycle
  logic [NUM_PORTS-1:0] admit_r;
  logic [NUM_PORTS-1:0] owed_admit_r;

  always_ff @(posedge i_clk) begin
    logic [CNT_W-1:0] free_nxt;
    logic [CNT_W-1:0] owed_nxt;
    logic [CNT_W-1:0] owed_others_nxt;
    free_nxt = free_r - CNT_W'(take) + CNT_W'(give);
    owed_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (held_nxt[p] < CNT_W'(RESERVE)) owed_nxt += CNT_W'(RESERVE) - held_nxt[p];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      owed_others_nxt = owed_nxt;
      if (held_nxt[p] < CNT_W'(RESERVE)) owed_others_nxt -= CNT_W'(RESERVE) - held_nxt[p];
      admit_r[p] <= i_rst_n && avail && held_nxt[p] < CNT_W'(CAP) && free_nxt != '0 &&
          (held_nxt[p] < CNT_W'(RESERVE) || free_nxt > owed_others_nxt);
      owed_admit_r[p] <= i_rst_n && held_nxt[p] < CNT_W'(RESERVE) && avail;
    end
  end

  // formal properties
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[p] <= CNT_W'(CAP));
    a_reserve_admit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_admit_r[p] || can[p]);

    a_admit_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) can[p] == admit_r[p]);
    a_count_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_tap[p] == held_r[p]);
    a_others_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) others_tap[p] == owed_others[p]);

    // helper invariants on the quota's cached compares, which let induction close early
    h_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_quota.below_r[p] == (held_r[p] < CNT_W'(RESERVE)));
    h_within :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_quota.within_r[p] == (held_r[p] <= CNT_W'(RESERVE)));
    h_admit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !admit_r[p] || (held_r[p] < CNT_W'(CAP) && free_r != '0 &&
          (held_r[p] < CNT_W'(RESERVE) || free_r > owed_others[p])));
    h_owed_admit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !owed_admit_r[p] || held_r[p] < CNT_W'(RESERVE));

    c_at_cap :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) held_r[p] == CNT_W'(CAP));
  end

  a_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r >= owed);
  a_table_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_r) + held_sum == 32'(TOTAL));
  a_free_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_quota.free_r == free_r);

  c_reserve_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    owed != '0 && free_r == owed && held_r[0] == '0);

`ifndef FORMAL
  // the same properties as concurrent assertions
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_sva
    s_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[p] == CNT_W'(CAP) |-> !can[p]);
    s_reserve_admit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_nxt[p] < CNT_W'(RESERVE) && avail |=> can[p]);
  end
  s_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) can != '0 |-> free_r > '0);
  s_free_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != give |=> u_quota.free_r == $past(
      u_quota.free_r
  ) + ($past(
      take
  ) ? -1 : 1));
`endif

endmodule
