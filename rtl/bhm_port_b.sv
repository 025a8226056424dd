module bhm_port_b
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation in aw order
    input  logic        i_alloc_valid,
    input  axi_id_t     i_alloc_id,
    input  seq_t        i_alloc_base,
    input  line_count_t i_alloc_lines,
    input  axi_resp_e   i_alloc_resp,
    output logic        o_full,
    output burst_tag_t  o_tag,
    output logic        o_cpl_busy,
    output seq_t        o_cpl_free,

    // w beats consumed and lines sent
    input logic                       i_wdone_valid,
    input burst_tag_t                 i_wdone_tag,
    input logic                       i_sent_valid,
    input logic       [ORD_IDX_W-1:0] i_sent_seq,
    input burst_tag_t                 i_sent_tag,

    // line completions
    input logic  i_wcpl_valid,
    input wcpl_t i_wcpl,

    // axi write response
    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,

    output logic o_idle
);

  localparam int NUM_IDS = 2 ** AXI_ID_W;
  localparam int RING_CNT_W = $clog2(MAX_BURSTS + 1);

  // burst table, allocated and retired in aw order
  logic        [MAX_BURSTS-1:0] valid_r;
  logic        [MAX_BURSTS-1:0] sent_r;
  logic        [MAX_BURSTS-1:0] done_r;
  logic        [MAX_BURSTS-1:0] wdone_r;
  logic        [MAX_BURSTS-1:0] cpl_r;
  logic        [MAX_BURSTS-1:0] pred_r;
  logic        [MAX_BURSTS-1:0] next_valid_r;
  burst_tag_t  [MAX_BURSTS-1:0] next_r;
  axi_id_t     [MAX_BURSTS-1:0] id_r;
  seq_t        [MAX_BURSTS-1:0] base_r;
  line_count_t [MAX_BURSTS-1:0] left_r;
  axi_resp_e   [MAX_BURSTS-1:0] resp_r;
  burst_tag_t                   head_r;
  burst_tag_t                   tail_r;
  logic        [RING_CNT_W-1:0] count_r;
  logic                         retire;
  burst_tag_t                   head_nxt;
  seq_t                         cpl_free_r;

  // youngest outstanding burst of every id
  logic        [   NUM_IDS-1:0] last_valid_r;
  burst_tag_t  [   NUM_IDS-1:0] last_tag_r;
  logic                         alloc_pred;
  burst_tag_t                   alloc_pred_tag;

  // line to burst map and completion pipeline
  burst_tag_t  [ ORD_DEPTH-1:0] map_r;
  logic                         cpl_valid_r;
  logic        [ ORD_IDX_W-1:0] cpl_seq_r;
  axi_resp_e                    cpl_resp_r;
  burst_tag_t                   cpl_tag;

  // response selection, one stage to pick and one to answer
  logic        [MAX_BURSTS-1:0] ready;
  logic                         pick;
  burst_tag_t                   pick_tag;
  logic                         sel_valid_r;
  burst_tag_t                   sel_tag_r;
  logic                         sel_fire;
  logic                         bvalid_r;
  axi_id_t                      bid_r;
  axi_resp_e                    bresp_r;

  // predecessor of a new burst, unless that burst answers in this cycle
  assign alloc_pred_tag = last_tag_r[i_alloc_id];
  assign alloc_pred = last_valid_r[i_alloc_id] && !(sel_fire && sel_tag_r == alloc_pred_tag);

  // completions, one cycle to register and one to update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= i_wcpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wcpl_valid) begin
      cpl_seq_r  <= i_wcpl.seq[ORD_IDX_W-1:0];
      cpl_resp_r <= i_wcpl.resp;
    end
  end

  assign cpl_tag = map_r[cpl_seq_r];

  always_ff @(posedge i_clk) begin
    if (i_sent_valid) begin
      map_r[i_sent_seq] <= i_sent_tag;
    end
  end

  // a burst answers once its beats are in, its lines are complete and its id is free
  assign ready = valid_r & ~sent_r & wdone_r & cpl_r & ~pred_r;
  assign sel_fire = sel_valid_r && (!bvalid_r || i_bready);
  assign pick = (ready != '0) && (!sel_valid_r || sel_fire);
  assign pick_tag = pick_from(ready, head_r);
  assign retire = (count_r != '0) && done_r[head_r];
  assign head_nxt = retire ? head_r + 1'b1 : head_r;

  // base of the oldest live burst, taken from the allocation when that burst is new
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && head_nxt == tail_r) begin
      cpl_free_r <= i_alloc_base;
    end else begin
      cpl_free_r <= base_r[head_nxt];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      sent_r       <= '0;
      done_r       <= '0;
      sel_valid_r  <= 1'b0;
      wdone_r      <= '0;
      cpl_r        <= '0;
      pred_r       <= '0;
      next_valid_r <= '0;
      last_valid_r <= '0;
      head_r       <= '0;
      tail_r       <= '0;
      count_r      <= '0;
    end else begin
      // retire in aw order
      if (retire) begin
        valid_r[head_r] <= 1'b0;
        head_r          <= head_r + 1'b1;
      end
      count_r <= count_r + RING_CNT_W'(i_alloc_valid) - RING_CNT_W'(retire);

      // picked, then answered: release the next burst of the id
      if (sel_fire || !sel_valid_r) begin
        sel_valid_r <= pick;
      end
      if (pick) begin
        sent_r[pick_tag] <= 1'b1;
      end
      if (sel_fire) begin
        done_r[sel_tag_r] <= 1'b1;
        if (next_valid_r[sel_tag_r]) begin
          pred_r[next_r[sel_tag_r]] <= 1'b0;
        end else begin
          last_valid_r[id_r[sel_tag_r]] <= 1'b0;
        end
      end

      if (i_wdone_valid) begin
        wdone_r[i_wdone_tag] <= 1'b1;
      end

      if (cpl_valid_r && left_r[cpl_tag] == line_count_t'(1)) begin
        cpl_r[cpl_tag] <= 1'b1;
      end

      // new burst
      if (i_alloc_valid) begin
        valid_r[tail_r]      <= 1'b1;
        sent_r[tail_r]       <= 1'b0;
        done_r[tail_r]       <= 1'b0;
        wdone_r[tail_r]      <= 1'b0;
        cpl_r[tail_r]        <= i_alloc_lines == '0;
        pred_r[tail_r]       <= alloc_pred;
        next_valid_r[tail_r] <= 1'b0;
        if (alloc_pred) begin
          next_valid_r[alloc_pred_tag] <= 1'b1;
        end
        last_valid_r[i_alloc_id] <= 1'b1;
        tail_r <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_valid_r) begin
      left_r[cpl_tag] <= left_r[cpl_tag] - 1'b1;
      if (resp_r[cpl_tag] == RESP_OKAY) begin
        resp_r[cpl_tag] <= cpl_resp_r;
      end
    end
    if (i_alloc_valid) begin
      id_r[tail_r] <= i_alloc_id;
      base_r[tail_r] <= i_alloc_base;
      left_r[tail_r] <= i_alloc_lines;
      resp_r[tail_r] <= i_alloc_resp;
      last_tag_r[i_alloc_id] <= tail_r;
      if (alloc_pred) begin
        next_r[alloc_pred_tag] <= tail_r;
      end
    end
  end

  // write response
  always_ff @(posedge i_clk) begin
    if (pick) begin
      sel_tag_r <= pick_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (!bvalid_r || i_bready) begin
      bvalid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_fire) begin
      bid_r   <= id_r[sel_tag_r];
      bresp_r <= resp_r[sel_tag_r];
    end
  end

  assign o_full     = count_r == RING_CNT_W'(MAX_BURSTS);
  assign o_tag      = tail_r;
  assign o_cpl_busy = count_r != '0;
  assign o_cpl_free = cpl_free_r;
  assign o_bvalid   = bvalid_r && i_rst_n;
  assign o_bid      = bid_r;
  assign o_bresp    = bresp_r;
  assign o_idle     = (count_r == '0) && !sel_valid_r && !bvalid_r;

`ifndef SYNTHESIS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_full)
  else $error("write burst allocated into a full table");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[tail_r])
  else $error("write burst allocated over a live entry");
  a_wcpl_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wcpl_valid |-> i_wcpl.port == PORT_W'(PORT))
  else $error("write completion for another port");
  a_cpl_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_valid_r |-> valid_r[cpl_tag] && !cpl_r[cpl_tag] && left_r[cpl_tag] != '0)
  else $error("write completion for a burst with no line outstanding");
  a_wdone_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdone_valid |-> valid_r[i_wdone_tag] && !wdone_r[i_wdone_tag])
  else $error("burst finished its beats twice");
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ))
  else $error("b changed while waiting");
  a_b_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_fire |-> sent_r[sel_tag_r] && !done_r[sel_tag_r] && !pred_r[sel_tag_r])
  else $error("b returned ahead of an older burst of its id");
  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> !(sel_valid_r && sel_tag_r == head_r))
  else $error("burst retired while its response is pending");
  a_cpl_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 |-> cpl_free_r == base_r[head_r])
  else $error("oldest burst base out of step with the table");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= MAX_BURSTS)
  else $error("write burst count out of range");
`endif

endmodule
