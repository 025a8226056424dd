module bhm_xbar
  import bhm_pkg::*;
(
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,

  // port requests
  input  logic     [NUM_PORTS-1:0]                  i_wline_valid,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]     i_wline_slice,
  input  wline_t   [NUM_PORTS-1:0]                  i_wline,
  output logic     [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_wline_credit,
  input  logic     [NUM_PORTS-1:0]                  i_rline_valid,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]     i_rline_slice,
  input  rline_t   [NUM_PORTS-1:0]                  i_rline,
  output logic     [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_rline_credit,

  // per (slice, port) queue heads
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_wq_valid,
  output wline_t   [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_wq,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  i_wq_pop,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_rq_valid,
  output rline_t   [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_rq,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  i_rq_pop,

  // write completions
  input  logic     [NUM_SLICES-1:0]                 i_slice_wcpl_valid,
  output logic     [NUM_SLICES-1:0]                 o_slice_wcpl_ready,
  input  wcpl_t    [NUM_SLICES-1:0]                 i_slice_wcpl,
  output logic     [NUM_PORTS-1:0]                  o_port_wcpl_valid,
  output wcpl_t    [NUM_PORTS-1:0]                  o_port_wcpl,

  // read ready notifications
  input  logic     [NUM_SLICES-1:0]                 i_slice_rrdy_valid,
  output logic     [NUM_SLICES-1:0]                 o_slice_rrdy_ready,
  input  rrdy_t    [NUM_SLICES-1:0]                 i_slice_rrdy,
  output logic     [NUM_PORTS-1:0]                  o_port_rrdy_valid,
  output rrdy_t    [NUM_PORTS-1:0]                  o_port_rrdy,

  // pulls and pulled data
  input  logic     [NUM_PORTS-1:0]                  i_port_pull_valid,
  output logic     [NUM_PORTS-1:0]                  o_port_pull_ready,
  input  pull_t    [NUM_PORTS-1:0]                  i_port_pull,
  output logic     [NUM_SLICES-1:0]                 o_slice_pull_valid,
  input  logic     [NUM_SLICES-1:0]                 i_slice_pull_ready,
  output pull_t    [NUM_SLICES-1:0]                 o_slice_pull,
  input  logic     [NUM_SLICES-1:0]                 i_slice_pdata_valid,
  output logic     [NUM_SLICES-1:0]                 o_slice_pdata_ready,
  input  pdata_t   [NUM_SLICES-1:0]                 i_slice_pdata,
  output logic     [NUM_PORTS-1:0]                  o_port_pdata_valid,
  output pdata_t   [NUM_PORTS-1:0]                  o_port_pdata,

  // ordering sideband
  input  logic     [NUM_SLICES-1:0]                 i_slice_evt_valid,
  input  own_evt_t [NUM_SLICES-1:0]                 i_slice_evt,
  output logic     [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_ord_evt_valid,
  output own_evt_t [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_ord_evt,
  input  logic     [NUM_SLICES-1:0]                 i_slice_rel_valid,
  input  rel_req_t [NUM_SLICES-1:0]                 i_slice_rel,
  output logic     [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_ord_rel_valid,
  output rel_req_t [NUM_PORTS-1:0][NUM_SLICES-1:0]  o_ord_rel,
  input  logic     [NUM_PORTS-1:0][NUM_SLICES-1:0]  i_ord_rel_rsp_valid,
  input  rel_rsp_t [NUM_PORTS-1:0][NUM_SLICES-1:0]  i_ord_rel_rsp,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_slice_rel_rsp_valid,
  output rel_rsp_t [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_slice_rel_rsp,
  input  logic     [NUM_PORTS-1:0]                  i_ord_commit_valid,
  input  commit_t  [NUM_PORTS-1:0]                  i_ord_commit,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_slice_commit_valid,
  output commit_t  [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_slice_commit,
  input  ord_heads_t [NUM_PORTS-1:0]                i_ord_heads,
  output seq_t     [NUM_SLICES-1:0][NUM_PORTS-1:0]  o_slice_heads
);

endmodule
