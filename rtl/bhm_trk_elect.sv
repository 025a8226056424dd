module bhm_trk_elect
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int N = NUM_TRK,
    localparam int IDX_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // candidate set of one line
    input logic                                i_valid,
    input logic       [IDX_W-1:0]              i_holder,
    input logic       [    N-1:0]              i_cand,
    input logic       [    N-1:0]              i_first,
    input logic       [    N-1:0]              i_low,
    input logic       [    N-1:0][STAMP_W-1:0] i_stamp,
    input logic       [    N-1:0]              i_line,
    input line_addr_t                          i_addr,

    // inbound snoops held in the slice
    input logic       [INSNP_DEPTH-1:0] i_isnp_busy,
    input line_addr_t [INSNP_DEPTH-1:0] i_isnp_addr,

    // elected tracker, LEVELS cycles later
    output logic             o_valid,
    output logic [IDX_W-1:0] o_holder,
    output logic             o_win_valid,
    output logic [IDX_W-1:0] o_win,
    output logic [    N-1:0] o_line,
    output logic             o_ibusy
);

  localparam int LEVELS = (N <= 16) ? 2 : (N <= 64) ? 3 : 4;
  localparam int LEAVES = 4 ** LEVELS;

  typedef struct packed {
    logic               valid;
    logic               low;
    logic               first;
    logic [STAMP_W-1:0] stamp;
    logic [IDX_W-1:0]   idx;
  } node_t;

  // a ranks ahead of b: the low class after the rest, the first class before the rest, then the
  // older stamp
  function automatic logic ahead(node_t a, node_t b);
    logic [STAMP_W-1:0] diff;
    diff = b.stamp - a.stamp;
    if (!a.valid) return 1'b0;
    if (!b.valid) return 1'b1;
    if (a.low != b.low) return b.low;
    if (a.first != b.first) return a.first;
    if (diff == '0) return a.idx < b.idx;
    return !diff[STAMP_W-1];
  endfunction

  function automatic node_t pick4(node_t [3:0] n);
    logic  [3:0] win;
    node_t       best;
    for (int i = 0; i < 4; i++) begin
      win[i] = 1'b1;
      for (int j = 0; j < 4; j++) begin
        if (j < i) win[i] &= ahead(n[i], n[j]);
        if (j > i) win[i] &= !ahead(n[j], n[i]);
      end
    end
    best = '0;
    for (int i = 0; i < 4; i++) begin
      if (win[i]) best |= n[i];
    end
    return best;
  endfunction

  node_t [LEAVES-1:0] leaf;

  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      leaf[i] = '0;
      if (i < N) begin
        leaf[i].valid = i_cand[i];
        leaf[i].low   = i_low[i];
        leaf[i].first = i_first[i];
        leaf[i].stamp = i_stamp[i];
        leaf[i].idx   = IDX_W'(i);
      end
    end
  end

  // one four-way reduction per stage
  logic [LEVELS-1:0] stage_valid_r;
  logic [LEVELS-1:0][IDX_W-1:0] stage_holder_r;

  for (genvar lv = 0; lv < LEVELS; lv++) begin : g_level
    localparam int SIZE = 4 ** (LEVELS - 1 - lv);
    node_t [  SIZE-1:0] node_r;
    node_t [4*SIZE-1:0] node_in;

    if (lv == 0) begin : g_leaf
      assign node_in = leaf;
    end else begin : g_inner
      assign node_in = g_level[lv-1].node_r;
    end

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < SIZE; k++) begin
        node_r[k] <= pick4(node_in[4*k+:4]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LEVELS-2:0], i_valid};
    end
  end

  // the line's trackers travel with the election
  logic [LEVELS-1:0][N-1:0] stage_line_r;

  always_ff @(posedge i_clk) begin
    stage_holder_r <= {stage_holder_r[LEVELS-2:0], i_holder};
    stage_line_r   <= {stage_line_r[LEVELS-2:0], i_line};
  end

  assign o_line = stage_line_r[LEVELS-1];

  // inbound snoops to the line, sampled in the cycle before the result. one that arrives later
  // looks the line up after the result has been applied
  line_addr_t [LEVELS-2:0] stage_addr_r;
  logic                    ibusy_r;

  if (LEVELS > 2) begin : g_addr_long
    always_ff @(posedge i_clk) stage_addr_r <= {stage_addr_r[LEVELS-3:0], i_addr};
  end else begin : g_addr_short
    always_ff @(posedge i_clk) stage_addr_r <= i_addr;
  end

  always_ff @(posedge i_clk) begin
    logic hit;
    hit = 1'b0;
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      hit |= i_isnp_busy[e] && i_isnp_addr[e] == stage_addr_r[LEVELS-2];
    end
    ibusy_r <= hit;
  end

  assign o_ibusy     = ibusy_r;

  assign o_valid     = stage_valid_r[LEVELS-1];
  assign o_holder    = stage_holder_r[LEVELS-1];
  assign o_win_valid = g_level[LEVELS-1].node_r[0].valid;
  assign o_win       = g_level[LEVELS-1].node_r[0].idx;

`ifndef SYNTHESIS
  // the request's inputs, delayed by LEVELS cycles to meet its result
  logic [LEVELS-1:0]                           chk_valid_r;
  logic [LEVELS-1:0][  IDX_W-1:0]              chk_holder_r;
  logic [LEVELS-1:0][      N-1:0]              chk_line_r;
  logic [LEVELS-1:0][      N-1:0]              chk_cand_r;
  logic [LEVELS-1:0][      N-1:0]              chk_first_r;
  logic [LEVELS-1:0][      N-1:0]              chk_low_r;
  logic [LEVELS-1:0][      N-1:0][STAMP_W-1:0] chk_stamp_r;
  logic [     N-1:0]                           chk_cand;
  logic [     N-1:0]                           chk_first;
  logic [     N-1:0]                           chk_low;
  logic [     N-1:0][STAMP_W-1:0]              chk_stamp;
  logic [     N-1:0]                           chk_ahead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= '0;
    end else begin
      chk_valid_r <= {chk_valid_r[LEVELS-2:0], i_valid};
    end
    chk_holder_r <= {chk_holder_r[LEVELS-2:0], i_holder};
    chk_line_r   <= {chk_line_r[LEVELS-2:0], i_line};
    chk_cand_r   <= {chk_cand_r[LEVELS-2:0], i_cand};
    chk_first_r  <= {chk_first_r[LEVELS-2:0], i_first};
    chk_low_r    <= {chk_low_r[LEVELS-2:0], i_low};
    chk_stamp_r  <= {chk_stamp_r[LEVELS-2:0], i_stamp};
  end

  assign chk_cand  = chk_cand_r[LEVELS-1];
  assign chk_first = chk_first_r[LEVELS-1];
  assign chk_low   = chk_low_r[LEVELS-1];
  assign chk_stamp = chk_stamp_r[LEVELS-1];

  // candidates that the election order puts ahead of the winner: a higher group (the passed-over
  // class last, group 1 first), or the same group and an earlier arrival. stamps wrap, so age is
  // the sign of their difference
  always_comb begin
    for (int j = 0; j < N; j++) begin
      logic [1:0] group_j;
      logic [1:0] group_w;
      logic signed [STAMP_W-1:0] age;
      group_j = {!chk_low[j], chk_first[j]};
      group_w = {!chk_low[o_win], chk_first[o_win]};
      age = $signed(chk_stamp[o_win] - chk_stamp[j]);
      chk_ahead[j] = chk_cand[j] && j != int'(o_win) &&
                     (group_j > group_w || (group_j == group_w && age > 0));
    end
  end

  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == chk_valid_r[LEVELS-1])
  else $error("election result not LEVELS cycles after its request");
  a_result_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_holder == chk_holder_r[LEVELS-1] && o_line == chk_line_r[LEVELS-1])
  else $error("election result carries another request's holder or line");
  a_win_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_win_valid == (chk_cand != '0) && (!o_win_valid || chk_cand[o_win]))
  else $error("elected tracker is not a candidate of the line");
  a_win_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_win_valid |-> chk_ahead == '0)
  else $error("a candidate ranks ahead of the elected tracker");
`endif

endmodule
