module bhm_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_valid
);

  // above 32 requesters the pick is split into groups of 16: the first requester of every group
  // is found in parallel, then the first group. the grant is the same as a flat pick, so narrow
  // and wide instances behave alike cycle for cycle
  localparam int GROUP_W = (N > 32) ? 16 : N;
  localparam int GROUPS = (N + GROUP_W - 1) / GROUP_W;
  localparam int PAD_N = GROUPS * GROUP_W;
  localparam int LOCAL_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1;
  localparam int GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // mask_r keeps requesters above the last winner; an empty masked set wraps to the full set
  logic [      PAD_N-1:0] mask_r;
  logic [      PAD_N-1:0] req_pad;
  logic [      PAD_N-1:0] mask_nxt;

  logic [    GROUP_W-1:0] group_req    [GROUPS];
  logic [    GROUP_W-1:0] group_masked [GROUPS];
  logic [    GROUP_W-1:0] above_req    [GROUPS];
  logic [    GROUP_W-1:0] above_masked [GROUPS];
  logic [    GROUP_W-1:0] first_req    [GROUPS];
  logic [    GROUP_W-1:0] first_masked [GROUPS];
  logic [    LOCAL_W-1:0] idx_req      [GROUPS];
  logic [    LOCAL_W-1:0] idx_masked   [GROUPS];
  logic [     GROUPS-1:0] any_req;
  logic [     GROUPS-1:0] any_masked;
  logic                   use_masked;
  logic [     GROUPS-1:0] group_cand;
  logic [     GROUPS-1:0] group_sel;
  logic [     GROUPS-1:0] groups_below;
  logic [    LOCAL_W-1:0] local_idx;
  logic [GROUP_IDX_W-1:0] group_idx;

  assign req_pad = PAD_N'(i_req);

  // first requester of each group, its index and the requesters above it
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_req[g]    = req_pad[g*GROUP_W+:GROUP_W];
    assign group_masked[g] = req_pad[g*GROUP_W+:GROUP_W] & mask_r[g*GROUP_W+:GROUP_W];

    always_comb begin
      above_req[g]    = '0;
      above_masked[g] = '0;
      for (int i = 1; i < GROUP_W; i++) begin
        above_req[g][i]    = above_req[g][i-1] | group_req[g][i-1];
        above_masked[g][i] = above_masked[g][i-1] | group_masked[g][i-1];
      end
    end

    assign first_req[g]    = group_req[g] & ~above_req[g];
    assign first_masked[g] = group_masked[g] & ~above_masked[g];
    assign any_req[g]      = (group_req[g] != '0);
    assign any_masked[g]   = (group_masked[g] != '0);

    always_comb begin
      idx_req[g]    = '0;
      idx_masked[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        idx_req[g] |= first_req[g][i] ? LOCAL_W'(i) : '0;
        idx_masked[g] |= first_masked[g][i] ? LOCAL_W'(i) : '0;
      end
    end
  end

  // first group
  assign use_masked = (any_masked != '0);
  assign group_cand = use_masked ? any_masked : any_req;

  always_comb begin
    groups_below = '0;
    for (int g = 1; g < GROUPS; g++) begin
      groups_below[g] = groups_below[g-1] | group_cand[g-1];
    end
  end

  assign group_sel = group_cand & ~groups_below;

  // grant, index and next mask from the chosen group
  for (genvar g = 0; g < GROUPS; g++) begin : g_grant
    assign mask_nxt[g*GROUP_W+:GROUP_W] =
        groups_below[g] ? '1 : group_sel[g] ? (use_masked ? above_masked[g] : above_req[g]) : '0;
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_grant[i] = group_sel[i/GROUP_W] &
        (use_masked ? first_masked[i/GROUP_W][i%GROUP_W] : first_req[i/GROUP_W][i%GROUP_W]);
  end

  always_comb begin
    local_idx = '0;
    group_idx = '0;
    for (int g = 0; g < GROUPS; g++) begin
      local_idx |= group_sel[g] ? (use_masked ? idx_masked[g] : idx_req[g]) : '0;
      group_idx |= group_sel[g] ? GROUP_IDX_W'(g) : '0;
    end
  end

  assign o_grant_idx = IDX_W'(group_idx * GROUP_W) | IDX_W'(local_idx);
  assign o_valid     = (any_req != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= mask_nxt;
    end
  end

`ifndef SYNTHESIS
  logic [N-1:0] flat_masked;
  logic [N-1:0] flat_grant;

  assign flat_masked = i_req & mask_r[N-1:0];
  assign flat_grant = (flat_masked != '0) ? (flat_masked & ~(flat_masked - 1'b1)) :
      (i_req & ~(i_req - 1'b1));

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("grant not one-hot");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("grant without request");
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_grant != '0))
  else $error("valid without grant");
  a_flat_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant == flat_grant)
  else $error("grouped pick differs from the first requester above the last winner");
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_grant[o_grant_idx])
  else $error("grant index does not match the grant");
`endif

endmodule
