module bhm_ord_select #(
    parameter  int N          = 256,
    parameter  int GROUP      = 16,
    localparam int IDX_W      = $clog2(N),
    localparam int NUM_GROUPS = N / GROUP,
    localparam int GROUP_W    = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    localparam int SUB_W      = $clog2(GROUP)
) (
    input  logic             i_valid,
    input  logic [IDX_W-1:0] i_idx,
    output logic [    N-1:0] o_sel
);

  logic [NUM_GROUPS-1:0] group_hit;
  logic [     GROUP-1:0] place_hit;

  // one-hot select of an entry from its group and its place in the group, so each output is the
  // and of two small decodes
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_hit[g] = i_valid && i_idx[IDX_W-1-:GROUP_W] == GROUP_W'(g);
    end
    for (int j = 0; j < GROUP; j++) place_hit[j] = (i_idx[SUB_W-1:0] == SUB_W'(j));
    for (int i = 0; i < N; i++) o_sel[i] = group_hit[i/GROUP] && place_hit[i%GROUP];
  end

  if (GROUP < 2 || (1 << SUB_W) != GROUP || NUM_GROUPS < 2 || (1 << IDX_W) != N ||
      NUM_GROUPS * GROUP != N)
  begin : g_size_check
    $error("entries must fill two or more groups, of a power of two each");
  end

endmodule
