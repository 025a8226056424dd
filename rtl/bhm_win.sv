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

  // lowest matching index wins
  always_comb begin
    hit   = 1'b0;
    index = '0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (match[w]) begin
        hit   = 1'b1;
        index = WIN_IDX_W'(w);
      end
    end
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

endmodule
