module bhm_dat
  import bhm_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  ord_heads_t                 i_heads,

  // line table allocation from the port
  output logic                       o_alloc_ready,
  output logic [RD_IDX_W-1:0]        o_alloc_idx,
  input  logic                       i_alloc_valid,
  input  rd_alloc_t                  i_alloc,

  // slices through the crossbar
  input  logic                       i_rrdy_valid,
  input  rrdy_t                      i_rrdy,
  output logic                       o_pull_valid,
  input  logic                       i_pull_ready,
  output pull_t                      o_pull,
  input  logic                       i_pdata_valid,
  input  pdata_t                     i_pdata,

  // lines to the port in per-ID order
  output logic                       o_deliver_valid,
  input  logic                       i_deliver_ready,
  output rd_deliver_t                o_deliver
);

endmodule
