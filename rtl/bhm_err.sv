module bhm_err
  import bhm_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // event sources
  input  logic [NUM_PORTS-1:0]       i_port_err_valid,
  output logic [NUM_PORTS-1:0]       o_port_err_ready,
  input  err_evt_t [NUM_PORTS-1:0]   i_port_err,
  input  logic [NUM_SLICES-1:0]      i_slice_err_valid,
  output logic [NUM_SLICES-1:0]      o_slice_err_ready,
  input  err_evt_t [NUM_SLICES-1:0]  i_slice_err,

  // record queue
  input  logic                       i_log_pop,
  output logic                       o_log_valid,
  output err_evt_t                   o_log_head,
  output logic [15:0]                o_log_overflow,

  // first error
  input  logic                       i_first_clear,
  output logic                       o_first_valid,
  output err_evt_t                   o_first_err,

  // interrupts, bit 0 non-fatal and bit 1 fatal
  input  logic [1:0]                 i_irq_enable,
  input  logic [1:0]                 i_irq_clear,
  output logic [1:0]                 o_irq_status,
  output logic [NUM_ERR_CODES-1:0]   o_count_evt,
  output logic                       o_irq_nonfatal,
  output logic                       o_irq_fatal
);

endmodule
