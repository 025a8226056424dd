module bhm_win_fv
  import bhm_pkg::*;
#(
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int WIN_W = $bits(window_t);
  localparam int LOW_W = 3;

  window_t   [NUM_WINDOWS-1:0] windows;
  logic      [PAGE_ADDR_W-1:0] page;
  logic                        load;
  logic                        hit;
  win_type_e                   kind;
  logic                        ns_honour;
  logic      [    SLICE_W-1:0] slice;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // in the narrow case every page number shares its upper bits, so pages meet windows often
  always_comb begin
    logic                   narrow;
    logic [PAGE_ADDR_W-1:0] upper;
    narrow = i_stim[0];
    upper  = i_stim[8+:PAGE_ADDR_W];
    page   = i_stim[64+:PAGE_ADDR_W];
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      windows[w] = i_stim[128+w*WIN_W+:WIN_W];
    end
    if (narrow) begin
      page[PAGE_ADDR_W-1:LOW_W] = upper[PAGE_ADDR_W-1:LOW_W];
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        windows[w].base[PAGE_ADDR_W-1:LOW_W]  = upper[PAGE_ADDR_W-1:LOW_W];
        windows[w].limit[PAGE_ADDR_W-1:LOW_W] = upper[PAGE_ADDR_W-1:LOW_W];
      end
    end
  end
  assign load = i_stim[1];

  bhm_win u_win (
      .i_clk       (i_clk),
      .i_windows   (windows),
      .i_load      (load),
      .i_page      (page),
      .o_hit       (hit),
      .o_kind      (kind),
      .o_ns_honour (ns_honour),
      .o_slice_base(slice)
  );

  // reference decode: the enabled window with the lowest index that holds the page
  logic                      ref_hit;
  logic    [  WIN_IDX_W-1:0] ref_index;
  logic    [    SLICE_W-1:0] ref_slice;
  window_t                   ref_window;
  logic    [LINE_ADDR_W-1:0] line;

  always_comb begin
    ref_hit   = 1'b0;
    ref_index = '0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (windows[w].enable && page >= windows[w].base && page <= windows[w].limit) begin
        ref_hit   = 1'b1;
        ref_index = WIN_IDX_W'(w);
      end
    end
    ref_window = windows[ref_index];
    line = {page, {(PAGE_OFFSET_W - LINE_OFFSET_W) {1'b0}}};
    ref_slice = '0;
    for (int b = 0; b < 32; b += SLICE_W) begin
      ref_slice ^= line[b+:SLICE_W];
    end
  end

  logic                    loaded_r;
  logic                    exp_hit_r;
  logic    [WIN_IDX_W-1:0] exp_index_r;
  window_t                 exp_window_r;
  logic    [  SLICE_W-1:0] exp_slice_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else if (load) loaded_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      exp_hit_r    <= ref_hit;
      exp_index_r  <= ref_index;
      exp_window_r <= ref_window;
      exp_slice_r  <= ref_slice;
    end
  end

  // formal properties
  a_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r || hit == exp_hit_r);
  a_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r || !exp_hit_r || kind == exp_window_r.kind);
  a_ns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r || !exp_hit_r || ns_honour == exp_window_r.ns_honour);
  a_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r || slice == exp_slice_r);

  c_blocked_over_later :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) loaded_r && hit && kind == WIN_BLOCKED && exp_index_r != '0);
  c_no_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) loaded_r && !hit);
  c_last_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r && hit && exp_index_r == WIN_IDX_W'(NUM_WINDOWS - 1) && kind == WIN_NONSNOOP);

`ifndef FORMAL
  // the same properties as concurrent assertions
  s_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> hit == $past(
      ref_hit
  ) && slice == $past(
      ref_slice
  ));
  s_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && ref_hit |=> kind == $past(
      ref_window.kind
  ) && ns_honour == $past(
      ref_window.ns_honour
  ));
  s_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && ref_hit && ref_window.kind == WIN_BLOCKED |=> hit && kind == WIN_BLOCKED);
`endif

endmodule
