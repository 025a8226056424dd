module bhm_trk_yield
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK,
    localparam int NT = RD_TRK + WR_TRK,
    localparam int RI_W = $clog2(RD_TRK),
    localparam int WI_W = $clog2(WR_TRK)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input seq_t [NUM_PORTS-1:0] i_heads,

    // allocation
    input logic            i_s0_new,
    input logic            i_s0_new_wr,
    input seq_t            i_seq,
    input seq_t            i_point,
    input logic [RI_W-1:0] i_nf_rd,
    input logic [WI_W-1:0] i_nf_wr,

    // table state
    input logic [NT-1:0]             i_used,
    input logic [NT-1:0]             i_wait,
    input logic [NT-1:0]             i_tok,
    input logic [NT-1:0][PORT_W-1:0] i_port,

    // events of the cycle
    input logic [WR_TRK-1:0] i_owned,
    input logic [WR_TRK-1:0] i_requeue,
    input logic [    NT-1:0] i_ychk_sel,

    output logic [WR_TRK-1:0] o_head,
    output logic [RD_TRK-1:0] o_passed,
    output logic [RD_TRK-1:0] o_late,
    output logic [    NT-1:0] o_ychk_req
);

  seq_t seq_r[WR_TRK];
  seq_t point_r[RD_TRK];
  seq_t [NUM_PORTS-1:0] heads_r;
  logic [WR_TRK-1:0] head_r;
  logic [RD_TRK-1:0] passed_r;
  logic [WR_TRK-1:0] wr_done_r, wr_done_nxt;
  logic [RD_TRK-1:0] rd_done_r, rd_done_nxt;
  logic [WR_TRK-1:0] wr_done;
  logic [RD_TRK-1:0] rd_done;
  logic owned_any_r;
  logic [$clog2(YIELD_LIMIT)-1:0] wait_cnt_r[RD_TRK];
  logic [RD_TRK-1:0] late_r;

  // an ownership change clears every done bit. the change is registered and the clear applied
  // at the register outputs, so the wide reduction of the table's next state ends at one flop
  assign wr_done = owned_any_r ? '0 : wr_done_r;
  assign rd_done = owned_any_r ? '0 : rd_done_r;

  // a waiting commit head, or a waiting read whose ordering point has passed and that has
  // waited YIELD_LIMIT cycles, searches for an owned holder once, and again after every
  // ownership change in the slice, because the holder may still have been snooping
  always_comb begin
    for (int w = 0; w < WR_TRK; w++) begin
      o_ychk_req[RD_TRK+w] = i_wait[RD_TRK+w] && !i_tok[RD_TRK+w] && head_r[w] && !wr_done[w];
    end
    for (int r = 0; r < RD_TRK; r++) begin
      o_ychk_req[r] = i_wait[r] && !i_tok[r] && passed_r[r] && late_r[r] && !rd_done[r];
    end
  end

  always_comb begin
    wr_done_nxt = wr_done & head_r;
    rd_done_nxt = rd_done & passed_r & i_wait[RD_TRK-1:0];
    if (i_s0_new && i_s0_new_wr) wr_done_nxt[i_nf_wr] = 1'b0;
    wr_done_nxt = wr_done_nxt & ~i_requeue;
    wr_done_nxt = wr_done_nxt | i_ychk_sel[NT-1:RD_TRK];
    rd_done_nxt = rd_done_nxt | i_ychk_sel[RD_TRK-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      passed_r  <= '0;
      wr_done_r <= '0;
      rd_done_r <= '0;
      owned_any_r <= 1'b0;
    end else begin
      wr_done_r   <= wr_done_nxt;
      rd_done_r   <= rd_done_nxt;
      owned_any_r <= i_owned != '0;
      for (int w = 0; w < WR_TRK; w++) begin
        head_r[w] <= i_used[RD_TRK+w] && seq_r[w] == heads_r[i_port[RD_TRK+w]];
      end
      // a new read counts as ahead of its ordering point until its own fields are compared.
      // the mark then stays set, because a head that runs more than half the sequence space past
      // a long waiting read would compare as behind its point again
      for (int r = 0; r < RD_TRK; r++) begin
        passed_r[r] <= (passed_r[r] || !seq_before(heads_r[i_port[r]], point_r[r])) &&
            !(i_s0_new && !i_s0_new_wr && i_nf_rd == RI_W'(r));
      end
    end
  end

  if (YIELD_LIMIT != 2 ** $clog2(YIELD_LIMIT)) begin : g_limit_check
    $error("the wait counter wraps at a power of two");
  end

  // read wait in the waiter set, restarted when the read leaves it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
      for (int r = 0; r < RD_TRK; r++) wait_cnt_r[r] <= '0;
    end else begin
      for (int r = 0; r < RD_TRK; r++) begin
        if (!i_wait[r]) begin
          wait_cnt_r[r] <= '0;
          late_r[r]     <= 1'b0;
        end else if (!late_r[r]) begin
          wait_cnt_r[r] <= wait_cnt_r[r] + 1'b1;
          late_r[r]     <= &wait_cnt_r[r];
        end
      end
    end
  end

  // table fields without reset
  always_ff @(posedge i_clk) begin
    if (i_s0_new && i_s0_new_wr) seq_r[i_nf_wr] <= i_seq;
    if (i_s0_new && !i_s0_new_wr) point_r[i_nf_rd] <= i_point;
    heads_r <= i_heads;
  end

  assign o_head   = head_r;
  assign o_passed = passed_r;
  assign o_late   = late_r;

`ifndef SYNTHESIS
  // done bits cleared at their inputs, as a reference for the late clear
  logic [WR_TRK-1:0] wr_done_chk_r;
  logic [RD_TRK-1:0] rd_done_chk_r;
  logic [WR_TRK-1:0] wr_done_chk;

  always_comb begin
    wr_done_chk = wr_done_chk_r & head_r;
    if (i_s0_new && i_s0_new_wr) wr_done_chk[i_nf_wr] = 1'b0;
    wr_done_chk = (wr_done_chk & ~i_requeue) | i_ychk_sel[NT-1:RD_TRK];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_owned != '0) begin
      wr_done_chk_r <= '0;
      rd_done_chk_r <= '0;
    end else begin
      wr_done_chk_r <= wr_done_chk;
      rd_done_chk_r <= (rd_done_chk_r & passed_r & i_wait[RD_TRK-1:0]) | i_ychk_sel[RD_TRK-1:0];
    end
  end

  a_done_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_done == wr_done_chk_r && rd_done == rd_done_chk_r)
  else $error("done bits differ from their clear at the inputs");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head_check
    logic [WR_TRK-1:0] of_port;
    always_comb begin
      for (int w = 0; w < WR_TRK; w++) of_port[w] = head_r[w] && i_port[RD_TRK+w] == PORT_W'(p);
    end
    a_one_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(of_port))
    else $error("two write trackers at the commit head of one port");
  end
`endif

endmodule
