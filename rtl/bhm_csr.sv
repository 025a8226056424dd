module bhm_csr
  import bhm_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // apb4
  input  logic                          i_psel,
  input  logic                          i_penable,
  input  logic                          i_pwrite,
  input  logic [APB_ADDR_W-1:0]         i_paddr,
  input  logic [APB_DATA_W-1:0]         i_pwdata,
  input  logic [APB_DATA_W/8-1:0]       i_pstrb,
  input  logic [2:0]                    i_pprot,
  output logic                          o_pready,
  output logic [APB_DATA_W-1:0]         o_prdata,
  output logic                          o_pslverr,

  // modes and windows
  output cfg_t                          o_cfg,
  input  logic [NUM_PORTS-1:0]          i_port_idle,
  input  logic [NUM_SLICES-1:0]         i_slice_idle,

  // counter events
  input  port_perf_t [NUM_PORTS-1:0]    i_port_perf,
  input  slice_perf_t [NUM_SLICES-1:0]  i_slice_perf,
  input  logic [NUM_ERR_CODES-1:0]      i_err_count,

  // error log
  output logic                          o_log_pop,
  input  logic                          i_log_valid,
  input  err_evt_t                      i_log_head,
  input  logic [15:0]                   i_log_overflow,
  output logic                          o_first_clear,
  input  logic                          i_first_valid,
  input  err_evt_t                      i_first_err,
  output logic [1:0]                    o_irq_enable,
  output logic [1:0]                    o_irq_clear,
  input  logic [1:0]                    i_irq_status
);

endmodule
