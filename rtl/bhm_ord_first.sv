module bhm_ord_first #(
    parameter  int WIDTH = 16,
    localparam int IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [WIDTH-1:0] i_vec,
    output logic             o_any,
    output logic [IDX_W-1:0] o_idx
);

  localparam int SPAN = 1 << IDX_W;

  // lowest set bit, found by halves so the index bits come from a tree of ors. the vector is
  // padded with zeros to a power of two
  always_comb begin
    logic [SPAN-1:0] part;
    logic            low_any;
    part  = SPAN'(i_vec);
    o_idx = '0;
    for (int level = IDX_W - 1; level >= 0; level--) begin
      low_any = 1'b0;
      for (int b = 0; b < (1 << level); b++) low_any |= part[b];
      o_idx[level] = !low_any;
      for (int b = 0; b < (1 << level); b++) begin
        if (!low_any) part[b] = part[b+(1<<level)];
      end
    end
  end

  assign o_any = (i_vec != '0);

  if (WIDTH < 1) begin : g_width_check
    $error("first-set search needs at least one bit");
  end

endmodule
