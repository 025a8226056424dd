module bhm_snp
  import bhm_pkg::*;
#(
  parameter int SLICE = 0
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // snoop requests from the tracker
  input  logic                       i_req_valid,
  output logic                       o_req_ready,
  input  snp_req_t                   i_req,

  // fabric
  output logic                       o_osnp_valid,
  input  logic                       i_osnp_ready,
  output osnp_t                      o_osnp,
  input  logic                       i_cresp_valid,
  input  cresp_t                     i_cresp,
  input  logic                       i_sdata_valid,
  input  sdata_t                     i_sdata,

  // decoded results
  output logic                       o_rsp_valid,
  output snp_rsp_t                   o_rsp,

  // status
  output logic                       o_err_valid,
  input  logic                       i_err_ready,
  output err_evt_t                   o_err,
  output logic [2:0]                 o_perf_snoop,
  output logic [2:0]                 o_perf_cresp,
  output logic                       o_perf_timeout,
  output logic                       o_idle
);

endmodule
