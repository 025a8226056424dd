module bhm_ord
  import bhm_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // port
  input  logic                       i_alloc_valid,
  input  ord_alloc_t                 i_alloc,
  input  logic                       i_bval_valid,
  input  ord_bval_t                  i_bval,
  output ord_heads_t                 o_heads,

  // slice sideband, one lane per slice
  input  logic [NUM_SLICES-1:0]      i_evt_valid,
  input  own_evt_t [NUM_SLICES-1:0]  i_evt,
  input  logic [NUM_SLICES-1:0]      i_rel_valid,
  input  rel_req_t [NUM_SLICES-1:0]  i_rel,
  output logic [NUM_SLICES-1:0]      o_rel_rsp_valid,
  output rel_rsp_t [NUM_SLICES-1:0]  o_rel_rsp,
  output logic                       o_commit_valid,
  output commit_t                    o_commit
);

endmodule
