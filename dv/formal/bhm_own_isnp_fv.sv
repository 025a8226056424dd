module bhm_own_isnp_fv
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int STIM_W = 2048
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int OCC_W = $clog2(INSNP_DEPTH + 2);

  logic                       isnp_valid;
  logic                       isnp_ready;
  isnp_t                      isnp;
  logic                       iresp_valid;
  iresp_t                     iresp;
  logic                       ilk_valid;
  logic                       ilk_ready;
  ilk_req_t                   ilk;
  logic                       rsp_valid;
  ilk_rsp_t                   rsp;
  logic     [INSNP_DEPTH-1:0] ans_rel;
  logic     [INSNP_DEPTH-1:0] ans_miss;
  logic     [INSNP_DEPTH-1:0] retry;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);
`endif

  // watched fabric tag, picked at reset
  logic [FAB_TAG_W-1:0] watch_tag_r;
  logic                 watch_out_r;
  logic [  INSNP_W-1:0] watch_entry_r;

  // fabric: a tag is not reused while its snoop is outstanding
  always_comb begin
    isnp      = '0;
    isnp.kind = isnp_type_e'(i_stim[8]);
    isnp.tag  = i_stim[16+:FAB_TAG_W];
    isnp.addr = i_stim[64+:LINE_ADDR_W];
  end
  assign isnp_valid = i_stim[0] && !(watch_out_r && isnp.tag == watch_tag_r);

  // tracker cam: every accepted lookup and every WAIT is answered later, one result a cycle
  logic [INSNP_DEPTH-1:0] asked_r;
  logic [INSNP_DEPTH-1:0] waiting_r;
  logic [INSNP_DEPTH-1:0] attached_r;
  logic [    INSNP_W-1:0] rsp_entry;
  logic                   lookup;

  assign ilk_ready = i_stim[1];
  assign lookup    = ilk_valid && ilk_ready;
  assign rsp_entry = i_stim[24+:INSNP_W];

  always_comb begin
    rsp        = '0;
    rsp.entry  = rsp_entry;
    rsp.res    = (i_stim[32+:2] == 2'd3) ? ILK_HOLD : ilk_res_e'(i_stim[32+:2]);
    rsp.owning = i_stim[34];
    rsp.w      = i_stim[40+:WR_TRK_W];
    rsp_valid  = i_stim[2] && (asked_r[rsp_entry] || waiting_r[rsp_entry]);
    retry      = '0;
    if (rsp_valid && rsp.res == ILK_HOLD && i_stim[3]) retry[rsp_entry] = 1'b1;
  end

  // owned writes answer each attached snoop once, released or miss
  assign ans_rel  = attached_r & i_stim[128+:INSNP_DEPTH] & i_stim[160+:INSNP_DEPTH];
  assign ans_miss = attached_r & i_stim[128+:INSNP_DEPTH] & ~i_stim[160+:INSNP_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_r    <= '0;
      waiting_r  <= '0;
      attached_r <= '0;
    end else begin
      logic [INSNP_DEPTH-1:0] asked;
      logic [INSNP_DEPTH-1:0] waiting;
      logic [INSNP_DEPTH-1:0] attached;
      asked    = asked_r;
      waiting  = waiting_r;
      attached = attached_r & ~(ans_rel | ans_miss);
      if (rsp_valid) begin
        asked[rsp_entry] = 1'b0;
        waiting[rsp_entry] = rsp.res == ILK_WAIT;
        attached[rsp_entry] = rsp.res == ILK_HOLD && !retry[rsp_entry];
      end
      if (lookup) asked[ilk.entry] = 1'b1;
      asked_r    <= asked;
      waiting_r  <= waiting;
      attached_r <= attached;
    end
  end

  bhm_own_isnp u_isnp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_isnp_valid   (isnp_valid),
      .o_isnp_ready   (isnp_ready),
      .i_isnp         (isnp),
      .o_iresp_valid  (iresp_valid),
      .o_iresp        (iresp),
      .o_ilk_valid    (ilk_valid),
      .i_ilk_ready    (ilk_ready),
      .o_ilk          (ilk),
      .i_ilk_rsp_valid(rsp_valid),
      .i_ilk_rsp      (rsp),
      .i_ans_rel      (ans_rel),
      .i_ans_miss     (ans_miss),
      .i_retry        (retry),
      .o_hold_valid   (),
      .o_hold_w       (),
      .o_hold_owning  (),
      .o_hold_entry   (),
      .o_answered     (),
      .o_perf_insnp   (),
      .o_perf_stall   (),
      .o_idle         ()
  );

  // snoops accepted and not yet answered, seen at the ports
  logic             accept;
  logic             watch_accept;
  logic             watch_answer;
  logic [OCC_W-1:0] occupied_r;
  logic [OCC_W-1:0] in_use;

  assign accept       = isnp_valid && isnp_ready;
  assign watch_accept = accept && isnp.tag == watch_tag_r;
  assign watch_answer = iresp_valid && iresp.tag == watch_tag_r;
  assign in_use       = occupied_r - OCC_W'(iresp_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r  <= '0;
      watch_tag_r <= i_stim[200+:FAB_TAG_W];
      watch_out_r <= 1'b0;
    end else begin
      occupied_r <= occupied_r + OCC_W'(accept) - OCC_W'(iresp_valid);
      if (watch_accept) begin
        watch_out_r   <= 1'b1;
        watch_entry_r <= u_isnp.free_idx;
      end else if (watch_answer) begin
        watch_out_r <= 1'b0;
      end
    end
  end

  // entry state of the queue, encoded as in the unit; used only by the helper invariants below
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_LOOK = 3'd2;
  localparam logic [2:0] ST_WAIT = 3'd3;
  localparam logic [2:0] ST_HOLD = 3'd4;

  logic [          2:0] st_tap [INSNP_DEPTH];
  logic [FAB_TAG_W-1:0] tag_tap[INSNP_DEPTH];
  logic [    OCC_W-1:0] busy;

  for (genvar e = 0; e < INSNP_DEPTH; e++) begin : g_tap
    assign st_tap[e]  = u_isnp.st_r[e];
    assign tag_tap[e] = u_isnp.req_r[e].tag;
  end

  always_comb begin
    busy = '0;
    for (int e = 0; e < INSNP_DEPTH; e++) busy += OCC_W'(st_tap[e] != ST_FREE);
  end

  // helper invariants, which make the properties inductive
  for (genvar e = 0; e < INSNP_DEPTH; e++) begin : g_helper
    h_asked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !asked_r[e] || st_tap[e] == ST_LOOK);
    h_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r[e] == (st_tap[e] == ST_WAIT));
    h_attached :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) attached_r[e] == (st_tap[e] == ST_HOLD));
    h_lookup :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_tap[e] != ST_LOOK || asked_r[e] != (ilk_valid && ilk.entry == INSNP_W'(e)));
    h_watch_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_tap[e] == ST_FREE || tag_tap[e] != watch_tag_r ||
          (watch_out_r && watch_entry_r == INSNP_W'(e)));
  end
  h_answer_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watch_answer || st_tap[watch_entry_r] == ST_FREE);
  h_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ilk_valid || st_tap[ilk.entry] == ST_LOOK);
  h_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use == busy);
  h_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !isnp_ready || busy < OCC_W'(INSNP_DEPTH));
  h_watch_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watch_out_r || watch_answer || tag_tap[watch_entry_r] == watch_tag_r);

  // formal properties
  a_answer_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !iresp_valid || occupied_r != '0);
  a_full_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !isnp_ready || in_use < OCC_W'(INSNP_DEPTH));
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use <= OCC_W'(INSNP_DEPTH));
  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_answer || watch_out_r);
  a_entry_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watch_out_r || !u_isnp.free_vec[watch_entry_r] || watch_answer);

  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) in_use == OCC_W'(INSNP_DEPTH));
  c_released :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_answer && iresp.resp == IRESP_RELEASED);

`ifndef FORMAL
  // the same properties as concurrent assertions
  s_full_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_use == OCC_W'(INSNP_DEPTH) |-> !isnp_ready);
  s_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_answer |=> !watch_out_r);
  s_entry_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_out_r && u_isnp.free_vec[watch_entry_r] |-> watch_answer);
`endif

endmodule
