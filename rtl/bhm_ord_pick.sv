module bhm_ord_pick #(
    parameter  int N          = 256,
    parameter  int GROUP      = 16,
    localparam int IDX_W      = $clog2(N),
    localparam int NUM_GROUPS = N / GROUP,
    localparam int GROUP_W    = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int SUB_W      = $clog2(GROUP)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic [GROUP_W-1:0] i_start,
    input  logic               i_take,
    output logic               o_valid,
    output logic [  IDX_W-1:0] o_idx
);

  // two registered stages: the first request of each group, then the first group from i_start.
  // the held candidate and the pick of this cycle are masked out of stage one, so the stages never
  // hand out one entry twice in a row. the pick is masked even when it is not loaded, which keeps
  // i_take off the stage-one path and only delays that entry by a cycle
  logic [NUM_GROUPS-1:0]            grp_any_r;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] grp_first_r;
  logic [NUM_GROUPS-1:0]            grp_any_nxt;
  logic [NUM_GROUPS-1:0][SUB_W-1:0] grp_first_nxt;

  logic [NUM_GROUPS-1:0]            upper_groups;
  logic [NUM_GROUPS-1:0]            upper_any;
  logic [NUM_GROUPS-1:0]            pick_onehot;
  logic                             pick_valid;
  logic [   GROUP_W-1:0]            pick_group;
  logic                             load;
  logic [         N-1:0]            hold_mask;
  logic [         N-1:0]            pick_mask;
  logic [         N-1:0]            req_masked;

  function automatic logic [NUM_GROUPS-1:0] first_group(logic [NUM_GROUPS-1:0] vec);
    return vec & ~(vec - 1'b1);
  endfunction

  // stage two
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      upper_groups[g] = (GROUP_W'(g) >= i_start);
    end
    upper_any   = grp_any_r & upper_groups;
    pick_onehot = (upper_any != '0) ? first_group(upper_any) : first_group(grp_any_r);
    pick_valid  = (grp_any_r != '0);
    pick_group  = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (pick_onehot[g]) pick_group = GROUP_W'(g);
    end
  end

  assign load = !o_valid || i_take;

  // stage one
  bhm_ord_select #(
      .N    (N),
      .GROUP(GROUP)
  ) u_hold_sel (
      .i_valid(o_valid),
      .i_idx  (o_idx),
      .o_sel  (hold_mask)
  );

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int j = 0; j < GROUP; j++) begin
        pick_mask[g*GROUP+j] = pick_onehot[g] && grp_first_r[g] == SUB_W'(j);
      end
    end
    req_masked = i_req & ~hold_mask & ~pick_mask;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    bhm_ord_first #(
        .WIDTH(GROUP)
    ) u_first (
        .i_vec(req_masked[g*GROUP+:GROUP]),
        .o_any(grp_any_nxt[g]),
        .o_idx(grp_first_nxt[g])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_any_r <= '0;
      o_valid   <= 1'b0;
    end else begin
      grp_any_r <= grp_any_nxt;
      if (load) o_valid <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    grp_first_r <= grp_first_nxt;
    if (load && pick_valid) o_idx <= {pick_group, grp_first_r[pick_group]};
  end

  // the entry index is built from the group and the place in it
  if (GROUP < 2 || (1 << SUB_W) != GROUP || NUM_GROUPS < 2 || NUM_GROUPS * GROUP != N)
  begin : g_size_check
    $error("entries must fill two or more groups, of a power of two each");
  end

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_onehot))
  else $error("group pick not one-hot");
`endif

endmodule
