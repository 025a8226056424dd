module bhm_fifo_fv #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 3,
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic             push;
  logic             pop;
  logic             full;
  logic             empty;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [CNT_W-1:0] count;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // the producer pushes into a full fifo only together with a pop
  assign pop   = i_stim[0] && !empty;
  assign push  = i_stim[1] && (!full || pop);
  assign wdata = i_stim[2+:WIDTH];

  bhm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (wdata),
      .o_full (full),
      .i_pop  (pop),
      .o_data (rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // occupancy seen at the ports
  logic [CNT_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
  end

  // one entry, picked at its push, followed to its pop
  logic             pick;
  logic             leave;
  logic             track_r;
  logic [CNT_W-1:0] ahead_r;
  logic [CNT_W-1:0] ahead_at_pick_r;
  logic [WIDTH-1:0] track_data_r;

  assign pick  = push && !track_r && i_stim[2+WIDTH];
  assign leave = track_r && pop && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (pick) begin
      track_r         <= 1'b1;
      ahead_r         <= count - CNT_W'(pop);
      ahead_at_pick_r <= count - CNT_W'(pop);
      track_data_r    <= wdata;
    end else if (track_r && pop) begin
      track_r <= ahead_r != '0;
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // formal properties
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= (CNT_W + 1)'(DEPTH));
  a_count_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W + 1)'(count) == held_r);
  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (held_r == (CNT_W + 1)'(DEPTH)));
  a_empty_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (held_r == '0));
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !track_r || ahead_r < count);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leave || rdata == track_data_r);

  c_full_push_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) full && push && pop);
  c_leave_deepest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    leave && ahead_at_pick_r == CNT_W'(DEPTH - 1));

`ifndef FORMAL
  // the same properties as concurrent assertions
  s_full_needs_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && full |-> pop);
  s_full_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full && push |=> full && count == CNT_W'(DEPTH));
  s_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !pop && !full |=> count == $past(
      count
  ) + 1'b1);
  s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> rdata == track_data_r);
  s_track_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_r && pop && ahead_r != '0 |=> track_r && ahead_r == $past(
      ahead_r
  ) - 1'b1);
`endif

endmodule
