module bhm_port_r
  import bhm_pkg::*;
  import bhm_port_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delivered lines
    input  logic        i_rd_deliver_valid,
    output logic        o_rd_deliver_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the entry index belongs to the return unit; beats follow the burst tag
    input  rd_deliver_t i_rd_deliver,
    /* verilator lint_on UNUSEDSIGNAL */

    // burst state from the ar side, tags back to it
    input  logic       i_state_valid,
    input  burst_tag_t i_state_tag,
    input  rstate_t    i_state,
    output logic       o_tag_free_valid,
    output burst_tag_t o_tag_free,
    output logic       o_stash_free_valid,
    output stash_idx_t o_stash_free,

    // axi read data
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [AXI_ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic [ RUSER_W-1:0] o_ruser,

    output logic o_idle
);

  typedef struct packed {
    logic [BURST_TAG_W-1:0] burst;
    logic                   last;
    axi_resp_e              resp;
    line_mask_t             poison;
    line_data_t             data;
  } rline_buf_t;

  localparam int LINE_DEPTH = 2;
  localparam int LINE_CNT_W = $clog2(LINE_DEPTH + 1);

  // delivered line buffer with a registered ready
  logic                        ready_r;
  logic                        dlv_hs;
  rline_buf_t                  line_in;
  rline_buf_t                  head;
  rline_buf_t                  line;
  logic                        line_valid;
  logic                        push;
  logic                        pop;
  logic                        full;
  logic                        empty;
  logic       [LINE_CNT_W-1:0] count;
  logic       [LINE_CNT_W-1:0] count_nxt;

  // beat state per burst
  rstate_t    [MAX_BURSTS-1:0] state_r;
  logic       [MAX_BURSTS-1:0] live_r;
  logic       [MAX_BURSTS-1:0] stashed_r;
  burst_tag_t                  burst;
  rstate_t                     state;
  logic                        beat_ready;
  logic                        emit_line;
  logic                        emit;
  logic                        last;
  page_off_t                   off_next;
  line_mask_t                  lanes;
  logic                        line_done;

  // start line stash and its replay
  line_data_t                  stash_data_r   [STASH_SLOTS];
  line_mask_t                  stash_poison_r [STASH_SLOTS];
  axi_resp_e                   stash_resp_r   [STASH_SLOTS];
  logic                        stash_load;
  logic                        stash;
  logic                        replay_start;
  logic                        replay_done;
  logic                        replay_r;
  burst_tag_t                  replay_tag_r;
  stash_idx_t                  replay_stash_r;
  line_data_t                  beat_data;
  line_mask_t                  beat_poison;
  axi_resp_e                   beat_resp;

  // r output
  logic                        rvalid_r;
  axi_id_t                     rid_r;
  logic       [    DATA_W-1:0] rdata_r;
  axi_resp_e                   rresp_r;
  logic                        rlast_r;
  logic                        ruser_r;

  assign dlv_hs = i_rd_deliver_valid && o_rd_deliver_ready;

  always_comb begin
    line_in.burst  = i_rd_deliver.burst;
    line_in.last   = i_rd_deliver.last;
    line_in.resp   = i_rd_deliver.resp;
    line_in.poison = i_rd_deliver.poison;
    line_in.data   = i_rd_deliver.data;
  end

  // a line delivered into an empty buffer gives its first beat at once
  assign line_valid = !empty || dlv_hs;
  assign line = empty ? line_in : head;
  assign pop = !empty && emit_line && line_done;
  assign push = dlv_hs && !(empty && emit_line && line_done);
  assign count_nxt = count + LINE_CNT_W'(push) - LINE_CNT_W'(pop);

  bhm_fifo #(
      .WIDTH($bits(rline_buf_t)),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (line_in),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= count_nxt < LINE_CNT_W'(LINE_DEPTH);
    end
  end

  // no transfer is accepted in reset, and one can be in the first cycle after it
  assign o_rd_deliver_ready = ready_r && i_rst_n;

  // next beat of the line, or of the stash while a replay runs
  assign beat_ready = !rvalid_r || i_rready;
  assign emit_line = line_valid && beat_ready && !replay_r;
  assign emit = emit_line || (replay_r && beat_ready);
  assign burst = replay_r ? replay_tag_r : line.burst;
  assign state = state_r[burst];
  assign last = state.beats == beat_count_t'(1);
  assign off_next = next_offset(state.offset, state.size, state.wrap_mask);
  assign lanes = lane_mask(state.offset[LINE_OFFSET_W-1:0], state.size);

  // an error burst answers every beat from its one entry
  assign line_done = last || (!state.failed &&
                     off_next[PAGE_OFFSET_W-1:LINE_OFFSET_W] !=
                     state.offset[PAGE_OFFSET_W-1:LINE_OFFSET_W]);

  always_ff @(posedge i_clk) begin
    if (i_state_valid) begin
      state_r[i_state_tag] <= i_state;
    end
    if (emit) begin
      state_r[burst].offset <= off_next;
      state_r[burst].beats  <= state.beats - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= '0;
      stashed_r <= '0;
    end else begin
      if (emit && last) begin
        live_r[burst] <= 1'b0;
      end
      if (stash) begin
        stashed_r[burst] <= 1'b1;
      end
      if (i_state_valid) begin
        live_r[i_state_tag]    <= 1'b1;
        stashed_r[i_state_tag] <= 1'b0;
      end
    end
  end

  // a revisit burst keeps its start line when its first beats leave it. the beats after the wrap
  // follow the last delivered line of the burst and are cut from the stash, while later lines wait.
  // the stash loads on every first beat, which keeps line_done off its enable
  assign stash_load = emit_line && state.revisit && !stashed_r[burst];
  assign stash = stash_load && line_done;
  assign replay_start = emit_line && line_done && line.last && !last;
  assign replay_done = replay_r && beat_ready && last;

  always_ff @(posedge i_clk) begin
    if (stash_load) begin
      stash_data_r[state.stash]   <= line.data;
      stash_poison_r[state.stash] <= line.poison;
      stash_resp_r[state.stash]   <= line.resp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= 1'b0;
    end else if (replay_start) begin
      replay_r <= 1'b1;
    end else if (replay_done) begin
      replay_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (replay_start) begin
      replay_tag_r   <= line.burst;
      replay_stash_r <= state.stash;
    end
  end

  assign beat_data   = replay_r ? stash_data_r[replay_stash_r] : line.data;
  assign beat_poison = replay_r ? stash_poison_r[replay_stash_r] : line.poison;
  assign beat_resp   = replay_r ? stash_resp_r[replay_stash_r] : line.resp;

  // r output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (!rvalid_r || i_rready) begin
      rvalid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      rid_r   <= state.id;
      rdata_r <= beat_data;
      rresp_r <= beat_resp;
      rlast_r <= last;
      ruser_r <= (beat_poison & lanes) != '0;
    end
  end

  assign o_tag_free_valid   = emit && last;
  assign o_tag_free         = burst;
  assign o_stash_free_valid = replay_done;
  assign o_stash_free       = replay_stash_r;
  assign o_rvalid           = rvalid_r && i_rst_n;
  assign o_rid              = rid_r;
  assign o_rdata            = rdata_r;
  assign o_rresp            = rresp_r;
  assign o_rlast            = rlast_r;
  assign o_ruser            = ruser_r;
  assign o_idle             = empty && !rvalid_r && !replay_r;

`ifndef SYNTHESIS
  a_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full)
  else $error("delivered line into a full buffer");
  a_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_valid |-> live_r[line.burst])
  else $error("line delivered for a burst with no state");
  a_state_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state_valid |-> !live_r[i_state_tag])
  else $error("burst state written over a live burst");
  a_last_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit_line && line_done && !state.revisit |-> line.last == last)
  else $error("line marked last does not end its burst");
  a_replay_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_start |-> state.revisit && stashed_r[burst])
  else $error("burst runs past its last line without a stashed start line");
  a_replay_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_r && beat_ready && !last |->
      off_next[PAGE_OFFSET_W-1:LINE_OFFSET_W] == state.offset[PAGE_OFFSET_W-1:LINE_OFFSET_W])
  else $error("replayed beats leave the start line");
  a_revisit_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit && last && state.revisit |-> replay_r)
  else $error("revisit burst ended outside its replay");
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rlast
  ) && $stable(
      o_rresp
  ))
  else $error("r changed while waiting");
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count) <= LINE_DEPTH)
  else $error("delivered line count out of range");
`endif

endmodule
