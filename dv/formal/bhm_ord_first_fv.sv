module bhm_ord_first_fv #(
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int NUM_CASES = 5;
  localparam int WIDTHS[NUM_CASES] = '{1, 3, 13, 16, 64};

  function automatic int first_set(logic [63:0] vec, int width);
    for (int i = 0; i < width; i++) begin
      if (vec[i]) return i;
    end
    return 0;
  endfunction

  for (genvar k = 0; k < NUM_CASES; k++) begin : g_case
    localparam int WIDTH = WIDTHS[k];
    localparam int IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

    logic [WIDTH-1:0] vec;
    logic             any;
    logic [IDX_W-1:0] idx;

    // a sparse vector now and then, so high first bits come up in simulation as well
    assign vec = i_stim[64*k+:WIDTH] & (i_stim[1024+k] ? i_stim[1280+64*k+:WIDTH] : '1);

    bhm_ord_first #(
        .WIDTH(WIDTH)
    ) u_first (
        .i_vec(vec),
        .o_any(any),
        .o_idx(idx)
    );

    // formal properties
    a_any :
    assert property (@(posedge i_clk) any == (vec != '0));
    a_first :
    assert property (@(posedge i_clk) !any || int'(idx) == first_set(64'(vec), WIDTH));

    c_top_bit :
    cover property (@(posedge i_clk) any && int'(idx) == WIDTH - 1);

`ifndef FORMAL
    // the same properties as concurrent assertions
    s_first :
    assert property (@(posedge i_clk)
      vec != '0 |-> vec[idx] && (vec & ((WIDTH'(1) << idx) - 1'b1)) == '0);
`endif
  end

  logic unused;
  assign unused = i_rst_n;

endmodule
