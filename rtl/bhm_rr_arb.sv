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

  // mask_r keeps requesters above the last winner; an empty masked set wraps to the full set
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_full;

  assign masked_req  = i_req & mask_r;
  assign pick_masked = masked_req & ~(masked_req - 1'b1);
  assign pick_full   = i_req & ~(i_req - 1'b1);
  assign o_grant     = (masked_req != '0) ? pick_masked : pick_full;
  assign o_valid     = (i_req != '0);

  // the grant is one-hot, so an or of the indices is the encode without a priority chain
  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      o_grant_idx |= o_grant[i] ? IDX_W'(i) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      mask_r <= ~((o_grant << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("grant not one-hot");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("grant without request");
`endif

endmodule
