module bhm_win
  import bhm_pkg::*;
(
    input  logic                        i_clk,
    input  window_t   [NUM_WINDOWS-1:0] i_windows,
    input  logic                        i_load,
    input  logic      [PAGE_ADDR_W-1:0] i_page,
    output logic                        o_hit,
    output win_type_e                   o_kind,
    output logic                        o_ns_honour,
    output logic      [    SLICE_W-1:0] o_slice_base
);

  logic       [NUM_WINDOWS-1:0] match;
  logic                         hit;
  logic       [  WIN_IDX_W-1:0] index;
  line_addr_t                   page_line;

  // compare against every window
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_match
    assign match[w] = i_windows[w].enable && (i_page >= i_windows[w].base) &&
                      (i_page <= i_windows[w].limit);
  end

  // lowest matching index wins, picked as a tree of pairs
  always_comb begin
    logic [NUM_WINDOWS-1:0]                valid;
    logic [NUM_WINDOWS-1:0][WIN_IDX_W-1:0] pos;
    valid = match;
    pos   = '0;
    for (int level = 0; level < WIN_IDX_W; level++) begin
      for (int n = 0; n < (NUM_WINDOWS >> (level + 1)); n++) begin
        pos[n]   = valid[2*n] ? pos[2*n] : (pos[2*n+1] | (WIN_IDX_W'(1) << level));
        valid[n] = valid[2*n] || valid[2*n+1];
      end
    end
    hit   = valid[0];
    index = pos[0];
  end

  // slice hash of the page; the line bits inside the page are folded in per line
  assign page_line = {i_page, {LINE_OFFSET_W{1'b0}}};

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_hit        <= hit;
      o_kind       <= i_windows[index].kind;
      o_ns_honour  <= i_windows[index].ns_honour;
      o_slice_base <= slice_of(page_line);
    end
  end

`ifndef SYNTHESIS
  a_lowest :
  assert property (@(posedge i_clk)
    hit |-> match[index] && (match & ((NUM_WINDOWS'(1) << index) - 1'b1)) == '0)
  else $error("window pick is not the lowest match");
  a_miss :
  assert property (@(posedge i_clk) !hit |-> match == '0)
  else $error("window miss with a matching window");
`endif

endmodule
