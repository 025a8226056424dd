module bhm_own_isnp
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // fabric
    input  logic   i_isnp_valid,
    output logic   o_isnp_ready,
    input  isnp_t  i_isnp,
    output logic   o_iresp_valid,
    output iresp_t o_iresp,

    // lookups in the tracker cam
    output logic     o_ilk_valid,
    input  logic     i_ilk_ready,
    output ilk_req_t o_ilk,
    input  logic     i_ilk_rsp_valid,
    input  ilk_rsp_t i_ilk_rsp,

    // owned writes
    output logic                   o_hold_valid,
    output logic [   WR_TRK_W-1:0] o_hold_w,
    output logic                   o_hold_owning,
    output logic [    INSNP_W-1:0] o_hold_entry,
    input  logic [INSNP_DEPTH-1:0] i_ans_rel,
    input  logic [INSNP_DEPTH-1:0] i_ans_miss,
    input  logic [INSNP_DEPTH-1:0] i_retry,
    output logic [INSNP_DEPTH-1:0] o_answered,

    // lines with an inbound snoop in the slice
    output logic       [INSNP_DEPTH-1:0] o_line_busy,
    output line_addr_t [INSNP_DEPTH-1:0] o_line_addr,

    // status
    output logic o_perf_insnp,
    output logic o_perf_stall,
    output logic o_idle
);

  typedef enum logic [2:0] {
    E_FREE = 3'd0,
    E_NEW  = 3'd1,
    E_LOOK = 3'd2,
    E_WAIT = 3'd3,
    E_HOLD = 3'd4,
    E_ANS  = 3'd5
  } entry_state_e;

  entry_state_e st_r   [INSNP_DEPTH];
  entry_state_e st_nxt [INSNP_DEPTH];
  isnp_t        req_r  [INSNP_DEPTH];
  iresp_e       ans_r  [INSNP_DEPTH];
  iresp_e       ans_nxt[INSNP_DEPTH];
  logic [INSNP_DEPTH-1:0] stalled_r, stalled_nxt;
  logic ready_r;

  logic [INSNP_DEPTH-1:0] free_vec, new_vec, ans_vec;
  logic [INSNP_W-1:0] free_idx;
  logic               free_any;
  logic [INSNP_W-1:0] new_idx, ans_idx;
  logic new_v, ans_v;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INSNP_DEPTH-1:0] new_grant, ans_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accept, look_free, look_load, look_direct, direct_miss, ans_load, stall_evt;
  logic ans_fast;
  logic [INSNP_W-1:0] ans_fast_e;

  always_comb begin
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      free_vec[e] = st_r[e] == E_FREE;
      new_vec[e]  = st_r[e] == E_NEW;
      ans_vec[e]  = st_r[e] == E_ANS;
    end
    free_idx = '0;
    free_any = 1'b0;
    for (int e = INSNP_DEPTH - 1; e >= 0; e--) begin
      if (free_vec[e]) begin
        free_idx = INSNP_W'(e);
        free_any = 1'b1;
      end
    end
  end

  bhm_rr_arb #(
      .N(INSNP_DEPTH)
  ) u_look_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (new_vec),
      .i_advance  (look_load),
      .o_grant    (new_grant),
      .o_grant_idx(new_idx),
      .o_valid    (new_v)
  );

  bhm_rr_arb #(
      .N(INSNP_DEPTH)
  ) u_ans_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ans_vec),
      .i_advance  (ans_load),
      .o_grant    (ans_grant),
      .o_grant_idx(ans_idx),
      .o_valid    (ans_v)
  );

  assign o_isnp_ready = ready_r;
  assign accept = i_isnp_valid && ready_r;

  // no lookup starts while an answer waits. a miss still goes out the cycle after its lookup,
  // ahead of the queued answers, because it must precede a later outbound snoop to its line, so
  // only the misses of lookups already under way can pass a waiting answer
  assign look_free = (!o_ilk_valid || i_ilk_ready) && !ans_v;
  assign look_load = new_v && look_free;
  // a snoop that finds the lookup path idle is looked up straight from the input
  assign look_direct = accept && !new_v && look_free;
  assign direct_miss = i_ilk_rsp_valid && i_ilk_rsp.res == ILK_MISS;
  assign ans_load = ans_v && !direct_miss;

  // an answer goes out the cycle it is given when no other answer waits
  always_comb begin
    ans_fast   = 1'b0;
    ans_fast_e = '0;
    for (int e = INSNP_DEPTH - 1; e >= 0; e--) begin
      if ((i_ans_rel[e] || i_ans_miss[e]) && st_r[e] == E_HOLD && !ans_v && !direct_miss) begin
        ans_fast   = 1'b1;
        ans_fast_e = INSNP_W'(e);
      end
    end
  end
  assign stall_evt = i_ilk_rsp_valid && i_ilk_rsp.res != ILK_MISS && !stalled_r[i_ilk_rsp.entry];

  assign o_hold_valid = i_ilk_rsp_valid && i_ilk_rsp.res == ILK_HOLD;
  assign o_hold_w = i_ilk_rsp.w;
  assign o_hold_owning = i_ilk_rsp.owning;
  assign o_hold_entry = i_ilk_rsp.entry;

  always_comb begin
    st_nxt      = st_r;
    ans_nxt     = ans_r;
    stalled_nxt = stalled_r;
    if (accept) begin
      st_nxt[free_idx]      = look_direct ? E_LOOK : E_NEW;
      stalled_nxt[free_idx] = 1'b0;
    end
    if (look_load) st_nxt[new_idx] = E_LOOK;
    if (i_ilk_rsp_valid) begin
      unique case (i_ilk_rsp.res)
        ILK_WAIT: st_nxt[i_ilk_rsp.entry] = E_WAIT;
        ILK_HOLD: st_nxt[i_ilk_rsp.entry] = E_HOLD;
        default:  st_nxt[i_ilk_rsp.entry] = E_FREE;
      endcase
      if (i_ilk_rsp.res != ILK_MISS) stalled_nxt[i_ilk_rsp.entry] = 1'b1;
    end
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      if (i_ans_rel[e] && st_r[e] == E_HOLD) begin
        st_nxt[e]  = E_ANS;
        ans_nxt[e] = IRESP_RELEASED;
      end
      if (i_ans_miss[e] && st_r[e] == E_HOLD) begin
        st_nxt[e]  = E_ANS;
        ans_nxt[e] = IRESP_MISS;
      end
      if (i_retry[e]) st_nxt[e] = E_NEW;
    end
    if (ans_load) st_nxt[ans_idx] = E_FREE;
    if (ans_fast) st_nxt[ans_fast_e] = E_FREE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < INSNP_DEPTH; e++) begin
        st_r[e] <= E_FREE;
      end
      o_line_busy   <= '0;
      stalled_r     <= '0;
      ready_r       <= 1'b0;
      o_ilk_valid   <= 1'b0;
      o_iresp_valid <= 1'b0;
      o_answered    <= '0;
      o_perf_insnp  <= 1'b0;
      o_perf_stall  <= 1'b0;
      o_idle        <= 1'b0;
    end else begin
      logic any_free;
      logic any_busy;
      st_r      <= st_nxt;
      stalled_r <= stalled_nxt;
      for (int e = 0; e < INSNP_DEPTH; e++) o_line_busy[e] <= st_nxt[e] != E_FREE;
      any_free = 1'b0;
      any_busy = 1'b0;
      for (int e = 0; e < INSNP_DEPTH; e++) begin
        if (st_nxt[e] == E_FREE) any_free = 1'b1;
        else any_busy = 1'b1;
      end
      // the entry freed by a late answer is not offered in the same cycle
      ready_r <= any_free;
      if (look_load || look_direct) o_ilk_valid <= 1'b1;
      else if (i_ilk_ready) o_ilk_valid <= 1'b0;
      o_iresp_valid <= direct_miss || ans_load || ans_fast;
      o_answered    <= '0;
      if (ans_load) o_answered[ans_idx] <= 1'b1;
      if (ans_fast) o_answered[ans_fast_e] <= 1'b1;
      o_perf_insnp <= accept;
      o_perf_stall <= stall_evt;
      o_idle       <= !any_busy && !o_ilk_valid && !o_iresp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) req_r[free_idx] <= i_isnp;
    ans_r <= ans_nxt;
    if (look_load) begin
      o_ilk.entry <= new_idx;
      o_ilk.kind  <= req_r[new_idx].kind;
      o_ilk.addr  <= req_r[new_idx].addr;
    end else if (look_direct) begin
      o_ilk.entry <= free_idx;
      o_ilk.kind  <= i_isnp.kind;
      o_ilk.addr  <= i_isnp.addr;
    end
    if (direct_miss) begin
      o_iresp.resp <= IRESP_MISS;
      o_iresp.tag  <= req_r[i_ilk_rsp.entry].tag;
    end else if (ans_load) begin
      o_iresp.resp <= ans_r[ans_idx];
      o_iresp.tag  <= req_r[ans_idx].tag;
    end else if (ans_fast) begin
      o_iresp.resp <= i_ans_rel[ans_fast_e] ? IRESP_RELEASED : IRESP_MISS;
      o_iresp.tag  <= req_r[ans_fast_e].tag;
    end
  end

  always_comb begin
    for (int e = 0; e < INSNP_DEPTH; e++) o_line_addr[e] = req_r[e].addr;
  end

`ifndef SYNTHESIS
  // cycles each answer has waited to be sent
  logic [7:0] ans_wait_r[INSNP_DEPTH];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      if (!i_rst_n || st_r[e] != E_ANS) ans_wait_r[e] <= '0;
      else if (ans_wait_r[e] != '1) ans_wait_r[e] <= ans_wait_r[e] + 1'b1;
    end
  end

  for (genvar e = 0; e < INSNP_DEPTH; e++) begin : g_ans_bound
    a_ans_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ans_wait_r[e] < 8'(INSNP_DEPTH))
    else $error("queued inbound answer waited %0d cycles", ans_wait_r[e]);
  end

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> free_any)
  else $error("inbound snoop accepted with a full queue");
  a_rsp_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ilk_rsp_valid |-> st_r[i_ilk_rsp.entry] == E_LOOK || st_r[i_ilk_rsp.entry] == E_WAIT)
  else $error("lookup result for an entry that did not ask");
  a_ilk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ilk_valid && !i_ilk_ready |=> o_ilk_valid && $stable(
      o_ilk
  ))
  else $error("lookup changed while stalled");
  a_one_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !(|(~free_vec & line_match(
      i_isnp.addr
  ))))
  else $error("second inbound snoop to one line");
`endif

`ifndef SYNTHESIS
  function automatic logic [INSNP_DEPTH-1:0] line_match(line_addr_t addr);
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      line_match[e] = req_r[e].addr == addr;
    end
  endfunction
`endif

endmodule
