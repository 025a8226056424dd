module bhm_err
  import bhm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // event sources
    input  logic     [ NUM_PORTS-1:0] i_port_err_valid,
    output logic     [ NUM_PORTS-1:0] o_port_err_ready,
    input  err_evt_t [ NUM_PORTS-1:0] i_port_err,
    input  logic     [NUM_SLICES-1:0] i_slice_err_valid,
    output logic     [NUM_SLICES-1:0] o_slice_err_ready,
    input  err_evt_t [NUM_SLICES-1:0] i_slice_err,

    // record queue
    input  logic            i_log_pop,
    output logic            o_log_valid,
    output err_evt_t        o_log_head,
    output logic     [15:0] o_log_overflow,

    // first error
    input  logic     i_first_clear,
    output logic     o_first_valid,
    output err_evt_t o_first_err,

    // interrupts, bit 0 non-fatal and bit 1 fatal
    input  logic [              1:0] i_irq_enable,
    input  logic [              1:0] i_irq_clear,
    output logic [              1:0] o_irq_status,
    output logic [NUM_ERR_CODES-1:0] o_count_evt,
    output logic                     o_irq_nonfatal,
    output logic                     o_irq_fatal
);

  localparam int NUM_SRC = NUM_PORTS + NUM_SLICES;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam int SKID_DEPTH = 2;
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int EVT_W = $bits(err_evt_t);
  localparam int STORE_DEPTH = ERR_QUEUE_DEPTH - 1;
  localparam int STORE_CNT_W = $clog2(ERR_QUEUE_DEPTH + 1);
  localparam int OVERFLOW_W = 16;

  // intake
  logic     [      NUM_SRC-1:0]                 src_valid;
  err_evt_t [      NUM_SRC-1:0]                 src_evt;
  logic     [      NUM_SRC-1:0]                 src_full;
  logic     [      NUM_SRC-1:0]                 src_empty;
  err_evt_t [      NUM_SRC-1:0]                 src_head;
  logic     [      NUM_SRC-1:0][SKID_CNT_W-1:0] src_count;
  logic     [      NUM_SRC-1:0]                 grant;
  logic     [        SRC_W-1:0]                 grant_idx;
  logic                                         grant_valid;
  logic                                         evt_valid_r;
  err_evt_t                                     evt_r;

  // first error
  logic                                         first_valid_r;
  err_evt_t                                     first_r;

  // record queue: a head register in front of a 31-entry store
  logic                                         head_valid_r;
  err_evt_t                                     head_r;
  logic                                         pop;
  logic                                         store_push;
  logic                                         store_pop;
  logic                                         store_full;
  logic                                         store_ram_full;
  logic                                         store_empty;
  err_evt_t                                     store_head;
  logic     [  STORE_CNT_W-1:0]                 store_count;
  logic                                         lost;
  logic     [   OVERFLOW_W-1:0]                 overflow_r;

  // interrupts and counter pulses
  logic     [              1:0]                 status_r;
  logic     [              1:0]                 status_set;
  logic     [              1:0]                 irq_r;
  logic     [NUM_ERR_CODES-1:0]                 count_evt_r;

  // per-source skid buffers
  assign src_valid = {i_slice_err_valid, i_port_err_valid};
  assign src_evt   = {i_slice_err, i_port_err};

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
    bhm_fifo #(
        .WIDTH(EVT_W),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (src_valid[i] && !src_full[i]),
        .i_data (src_evt[i]),
        .o_full (src_full[i]),
        .i_pop  (grant[i]),
        .o_data (src_head[i]),
        .o_empty(src_empty[i]),
        .o_count(src_count[i])
    );
  end

  assign o_port_err_ready  = ~src_full[NUM_PORTS-1:0];
  assign o_slice_err_ready = ~src_full[NUM_SRC-1:NUM_PORTS];

  // one event per cycle, round robin over the sources
  bhm_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (~src_empty),
      .i_advance  (1'b1),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else begin
      evt_valid_r <= grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_valid) begin
      evt_r <= src_head[grant_idx];
    end
  end

  // first error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
    end else if (i_first_clear) begin
      first_valid_r <= 1'b0;
    end else if (evt_valid_r) begin
      first_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_valid_r && !first_valid_r && !i_first_clear) begin
      first_r <= evt_r;
    end
  end

  // record queue
  assign pop = i_log_pop && head_valid_r;
  assign store_pop = pop && !store_empty;
  assign store_push = evt_valid_r && head_valid_r && (!store_empty || !pop) &&
                      (!store_full || store_pop);
  assign lost = evt_valid_r && head_valid_r && store_full && !pop;

  // sized to a power of two, the last entry is never used
  bhm_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(ERR_QUEUE_DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (store_push),
      .i_data (evt_r),
      .o_full (store_ram_full),
      .i_pop  (store_pop),
      .o_data (store_head),
      .o_empty(store_empty),
      .o_count(store_count)
  );

  assign store_full = (int'(store_count) == STORE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (!head_valid_r || pop) begin
      head_valid_r <= evt_valid_r || !store_empty;
    end
  end

  // the store feeds the head first, so a new event enters the head only when the store is empty
  always_ff @(posedge i_clk) begin
    if (!head_valid_r || pop) begin
      if (!store_empty) begin
        head_r <= store_head;
      end else if (evt_valid_r) begin
        head_r <= evt_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
    end else if (lost && overflow_r != '1) begin
      overflow_r <= overflow_r + 1'b1;
    end
  end

  // interrupt status, a new event wins over a clear
  assign status_set = evt_valid_r ? {evt_r.fatal, !evt_r.fatal} : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r    <= '0;
      irq_r       <= '0;
      count_evt_r <= '0;
    end else begin
      status_r    <= (status_r & ~i_irq_clear) | status_set;
      irq_r       <= status_r & i_irq_enable;
      count_evt_r <= evt_valid_r ? NUM_ERR_CODES'(1) << evt_r.code : '0;
    end
  end

  // outputs
  assign o_log_valid    = head_valid_r;
  assign o_log_head     = head_r;
  assign o_log_overflow = overflow_r;
  assign o_first_valid  = first_valid_r;
  assign o_first_err    = first_r;
  assign o_irq_status   = status_r;
  assign o_count_evt    = count_evt_r;
  assign o_irq_nonfatal = irq_r[0];
  assign o_irq_fatal    = irq_r[1];

`ifndef SYNTHESIS
  for (genvar i = 0; i < NUM_SRC; i++) begin : g_src_check
    a_skid_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(src_count[i]) <= SKID_DEPTH)
    else $error("skid count out of range");
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_port_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_err_valid[p] && !o_port_err_ready[p] |=> i_port_err_valid[p] && $stable(
        i_port_err[p]
    ))
    else $error("port error event dropped while stalled");
  end
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    a_slice_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_err_valid[s] && !o_slice_err_ready[s] |=>
      i_slice_err_valid[s] && $stable(
        i_slice_err[s]
    ))
    else $error("slice error event dropped while stalled");
  end
  a_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    evt_valid_r |-> evt_r.code != ERR_NONE && int'(evt_r.code) < NUM_ERR_CODES)
  else $error("error event with an invalid code");
  a_store_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_valid_r |-> store_empty)
  else $error("record store holds entries behind an empty head");
  a_store_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(store_count) <= STORE_DEPTH && !store_ram_full)
  else $error("record store count out of range");
  a_count_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_count_evt))
  else $error("more than one error counted in a cycle");
`endif

endmodule
