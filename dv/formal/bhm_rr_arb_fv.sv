module bhm_rr_arb_fv #(
    parameter int N      = 4,
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1);

  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             valid;
  logic [IDX_W-1:0] pick;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  assign req     = i_stim[N-1:0];
  assign advance = i_stim[N];
  assign pick    = i_stim[N+1+:IDX_W];

  bhm_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

  // one requester, picked at reset, and the grants to others while it requests
  logic [ IDX_W-1:0] watch_r;
  logic [WAIT_W-1:0] passed_r;
  logic              taken;

  assign taken = advance && valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= (int'(pick) < N) ? pick : '0;
      passed_r <= '0;
    end else if (!req[watch_r] || (taken && grant[watch_r])) begin
      passed_r <= '0;
    end else if (taken) begin
      passed_r <= passed_r + 1'b1;
    end
  end

  // formal properties
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & (grant - 1'b1)) == '0);
  a_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant == '0) == (req == '0));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (req != '0));
  a_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~req) == '0);
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid || grant == (N'(1) << grant_idx));
  a_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r < WAIT_W'(N));

  c_longest_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    passed_r == WAIT_W'(N - 1) && taken && grant[watch_r]);

`ifndef FORMAL
  // the same properties as concurrent assertions
  s_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  s_grant_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req != '0 |-> $onehot(grant));
  s_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> req[grant_idx]);
  s_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req[watch_r] && passed_r == WAIT_W'(N - 1) && taken |-> grant[watch_r]);
`endif

endmodule
