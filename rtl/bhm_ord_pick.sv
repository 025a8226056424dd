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

  // lowest set bit of a group, found by halves so the index bits come from a tree of ors
  function automatic logic [SUB_W-1:0] first_set(logic [GROUP-1:0] vec);
    logic [GROUP-1:0] part;
    logic [SUB_W-1:0] idx;
    logic             low_any;
    part = vec;
    for (int level = SUB_W - 1; level >= 0; level--) begin
      low_any = 1'b0;
      for (int b = 0; b < (1 << level); b++) low_any |= part[b];
      idx[level] = !low_any;
      for (int b = 0; b < (1 << level); b++) begin
        if (!low_any) part[b] = part[b+(1<<level)];
      end
    end
    return idx;
  endfunction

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
  always_comb begin
    hold_mask = '0;
    pick_mask = '0;
    if (o_valid) hold_mask[o_idx] = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (pick_onehot[g]) pick_mask[g*GROUP+int'(grp_first_r[g])] = 1'b1;
    end
    req_masked = i_req & ~hold_mask & ~pick_mask;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      grp_any_nxt[g]   = (req_masked[g*GROUP+:GROUP] != '0);
      grp_first_nxt[g] = first_set(req_masked[g*GROUP+:GROUP]);
    end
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

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_onehot))
  else $error("group pick not one-hot");
  a_group_size :
  assert property (@(posedge i_clk) NUM_GROUPS * GROUP == N)
  else $error("entry count must be a multiple of the group size");
`endif

endmodule
