module bhm_credit_fv
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int CREDIT_W = $clog2(XQ_DEPTH + 1);
  localparam int LINE_IDX_W = PAGE_OFFSET_W - LINE_OFFSET_W;

  logic                   wvalid;
  logic                   wready;
  logic                   ctx_valid;
  logic                   ctx_ready;
  wctx_t                  ctx;
  logic                   wline_valid;
  logic  [   SLICE_W-1:0] wline_slice;
  logic  [NUM_SLICES-1:0] credit;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // full-line incrementing bursts inside one page. data and strobes reach no control decision of
  // the gatherer, so they are held constant to keep the solver small
  always_comb begin
    logic [LINE_IDX_W-1:0] first;
    logic [LINE_IDX_W-1:0] span;
    ctx   = i_stim[512+:$bits(wctx_t)];
    first = i_stim[16+:LINE_IDX_W];
    span  = i_stim[24+:LINE_IDX_W] & {2'b00, {(LINE_IDX_W - 2) {1'b1}}};
    if (32'(first) + 32'(span) >= 32'(1 << LINE_IDX_W)) first = '0;
    ctx.failed    = 1'b0;
    ctx.start     = {first, {LINE_OFFSET_W{1'b0}}};
    ctx.size      = AXI_SIZE_W'(LINE_OFFSET_W);
    ctx.wrap_mask = '1;
    ctx.revisit   = 1'b0;
    ctx.len       = AXI_LEN_W'(span);
    ctx.lines     = line_count_t'(span) + 1'b1;
  end
  assign ctx_valid = i_stim[0] && ctx_ready;
  assign wvalid    = i_stim[1];

  bhm_port_w u_port_w (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wvalid        (wvalid),
      .o_wready        (wready),
      .i_wdata         ('0),
      .i_wstrb         ('1),
      .i_wlast         (i_stim[2]),
      .i_ctx_valid     (ctx_valid),
      .i_ctx           (ctx),
      .o_ctx_ready     (ctx_ready),
      .o_ord_bval_valid(),
      .o_ord_bval      (),
      .o_wline_valid   (wline_valid),
      .o_wline_slice   (wline_slice),
      .o_wline         (),
      .i_wline_credit  (credit),
      .o_wdone_valid   (),
      .o_wdone_tag     (),
      .o_sent_valid    (),
      .o_sent_seq      (),
      .o_sent_tag      (),
      .o_err_valid     (),
      .i_err_ready     (i_stim[3]),
      .o_err           (),
      .o_idle          ()
  );

  logic [NUM_SLICES-1:0]       arrive;
  logic [NUM_SLICES-1:0][31:0] port_credit;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_tap
    assign arrive[s]      = wline_valid && wline_slice == SLICE_W'(s);
    assign port_credit[s] = 32'(u_port_w.credit_r[s]);
  end

  bhm_xq_model_fv #(
      .SLICES(NUM_SLICES),
      .DEPTH (XQ_DEPTH)
  ) u_queues (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_arrive     (arrive),
      .i_pop_try    (i_stim[4+:NUM_SLICES]),
      .i_credit_try (i_stim[8+:NUM_SLICES]),
      .i_port_credit(port_credit),
      .o_credit     (credit)
  );

`ifndef FORMAL
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    // the same properties as concurrent assertions
    s_send_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_port_w.send && u_port_w.line_head.slice == SLICE_W'(s) |-> u_port_w.credit_r[s] != '0);
    s_credit_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit[s] && !(u_port_w.send && u_port_w.line_head.slice == SLICE_W'(s)) |=>
        u_port_w.credit_r[s] == $past(
        u_port_w.credit_r[s]
    ) + 1'b1 && u_port_w.credit_r[s] <= CREDIT_W'(XQ_DEPTH));
  end
`endif

endmodule
