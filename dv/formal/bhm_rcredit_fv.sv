module bhm_rcredit_fv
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

  logic                  rline_valid;
  logic [   SLICE_W-1:0] rline_slice;
  logic [NUM_SLICES-1:0] credit;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // the read return unit keeps an offered index until it is taken
  logic                offer_r;
  logic [RD_IDX_W-1:0] offer_idx_r;
  logic                alloc_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= 1'b0;
    end else if (!offer_r || alloc_valid) begin
      offer_r     <= i_stim[1];
      offer_idx_r <= i_stim[192+:RD_IDX_W];
    end
  end

  // stash entries come back after any delay
  logic                         state_valid;
  rstate_t                      state;
  logic       [STASH_SLOTS-1:0] stash_held_r;
  logic                         stash_free_valid;
  stash_idx_t                   stash_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_held_r <= '0;
    end else begin
      if (stash_free_valid) stash_held_r[stash_free] <= 1'b0;
      if (state_valid && state.revisit) stash_held_r[state.stash] <= 1'b1;
    end
  end

  assign stash_free       = stash_idx_t'(i_stim[12+:STASH_W]);
  assign stash_free_valid = i_stim[3] && stash_held_r[stash_free];

  // no writes outstanding, so every read passes its ordering point at once. burst tags are not
  // returned, and the reset that comes every few thousand cycles gives them back
  bhm_port_ar u_port_ar (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_windows         (i_stim[512+:$bits(window_t)*NUM_WINDOWS]),
      .i_mode            (ord_mode_e'(i_stim[4+:2] % 3)),
      .i_spec_en         (i_stim[6]),
      .i_poison_fatal    (i_stim[7]),
      .i_timeout         (timeout_t'(i_stim[16+:$bits(timeout_t)])),
      .i_drain           (1'b0),
      .i_arvalid         (i_stim[0]),
      .o_arready         (),
      .i_arid            (i_stim[32+:AXI_ID_W]),
      .i_araddr          (i_stim[64+:ADDR_W]),
      .i_arlen           (i_stim[128+:AXI_LEN_W] & 8'h0f),
      .i_arsize          (i_stim[136+:AXI_SIZE_W]),
      .i_arburst         (i_stim[140+:2]),
      .i_arlock          (i_stim[142]),
      .i_aruser          (i_stim[160+:AXUSER_W]),
      .i_aw_hs           (1'b0),
      .i_aw_hs_count     ('0),
      .i_alloc_count     ('0),
      .i_tail            ('0),
      .i_heads           ('0),
      .o_rd_wait         (),
      .o_rd_point        (),
      .i_rd_alloc_ready  (offer_r),
      .i_rd_alloc_idx    (offer_idx_r),
      .o_rd_alloc_valid  (alloc_valid),
      .o_rd_alloc        (),
      .o_rline_valid     (rline_valid),
      .o_rline_slice     (rline_slice),
      .o_rline           (),
      .i_rline_credit    (credit),
      .o_state_valid     (state_valid),
      .o_state_tag       (),
      .o_state           (state),
      .i_tag_free_valid  (1'b0),
      .i_tag_free        ('0),
      .i_stash_free_valid(stash_free_valid),
      .i_stash_free      (stash_free),
      .o_err_valid       (),
      .i_err_ready       (i_stim[2]),
      .o_err             (),
      .o_idle            ()
  );

  logic [NUM_SLICES-1:0]       arrive;
  logic [NUM_SLICES-1:0][31:0] port_credit;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_tap
    assign arrive[s]      = rline_valid && rline_slice == SLICE_W'(s);
    assign port_credit[s] = 32'(u_port_ar.credit_r[s]);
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
      u_port_ar.send && u_port_ar.cand.slice == SLICE_W'(s) |-> u_port_ar.credit_r[s] != '0);
    s_fast_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_port_ar.fast && u_port_ar.issue_entry.slice == SLICE_W'(s) |-> u_port_ar.credit_r[s] != '0);
    s_credit_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit[s] && !u_port_ar.send && !u_port_ar.fast |=>
        u_port_ar.credit_r[s] == $past(
        u_port_ar.credit_r[s]
    ) + 1'b1 && u_port_ar.credit_r[s] <= CREDIT_W'(XQ_DEPTH));
  end
`endif

endmodule
