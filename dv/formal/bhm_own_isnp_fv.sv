module bhm_own_isnp_fv
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int STIM_W       = 2048,
    // environment: 0 free, 1 bounded, 2 drawn at every reset
    parameter int ENV          = 2,
    parameter int STALL_MAX    = 1,
    parameter int RESULT_MAX   = 4,
    parameter int HOLD_MAX     = 4,
    parameter int RETRY_MAX    = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  // longest stay of the watched snoop in the lookup queue, in lookup, held and in the answer
  // queue. while it is queued, the other entries make at most INSNP_DEPTH - 1 lookups ahead of it
  // and send at most 2 * (INSNP_DEPTH - 1) answers, each of which can hold the lookups for a cycle
  localparam int QUEUED_MAX = 3 * (INSNP_DEPTH - 1) * (STALL_MAX + 1) + STALL_MAX + 1;
  localparam int LOOKUP_MAX = STALL_MAX + RESULT_MAX + 1;
  localparam int HELD_MAX = HOLD_MAX + 1;
  localparam int ANSWER_MAX = INSNP_DEPTH;
  localparam int ROUND_MAX = QUEUED_MAX + LOOKUP_MAX;
  localparam int RESPONSE_MAX = 1 + (RETRY_MAX + 1) * ROUND_MAX + HELD_MAX + ANSWER_MAX;

  localparam int OCC_W = $clog2(INSNP_DEPTH + 2);
  localparam int AGE_W = $clog2(RESPONSE_MAX + 2);
  localparam int STEP_W = 8;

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

  // environment mode
  logic bounded_r;
  logic bounded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bounded_r <= i_stim[300];
  end
  assign bounded = (ENV == 2) ? bounded_r : (ENV == 1);

  // watched fabric tag, picked at reset
  logic [FAB_TAG_W-1:0] watch_tag_r;
  logic                 watch_out_r;
  logic [  INSNP_W-1:0] watch_entry_r;
  logic                 accept;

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
  logic [     STEP_W-1:0] stall_r;
  logic [     STEP_W-1:0] result_age_r;
  logic [     STEP_W-1:0] hold_age_r;
  logic [     STEP_W-1:0] retries_r;
  logic                   watch_looking;
  logic                   watch_held;
  logic                   force_result;
  logic                   force_answer;

  assign watch_looking = watch_out_r && (asked_r[watch_entry_r] || waiting_r[watch_entry_r]);
  assign watch_held = watch_out_r && attached_r[watch_entry_r];
  assign force_result = bounded && watch_looking && result_age_r >= STEP_W'(RESULT_MAX);
  assign force_answer = bounded && watch_held && hold_age_r >= STEP_W'(HOLD_MAX);

  assign ilk_ready = i_stim[1] || (bounded && stall_r >= STEP_W'(STALL_MAX));
  assign lookup    = ilk_valid && ilk_ready;
  assign rsp_entry = force_result ? watch_entry_r : i_stim[24+:INSNP_W];

  always_comb begin
    rsp        = '0;
    rsp.entry  = rsp_entry;
    rsp.res    = (i_stim[32+:2] == 2'd3) ? ILK_HOLD : ilk_res_e'(i_stim[32+:2]);
    rsp.owning = i_stim[34];
    rsp.w      = i_stim[40+:WR_TRK_W];
    if (force_result) rsp.res = i_stim[33] ? ILK_HOLD : ILK_MISS;
    rsp_valid = force_result || (i_stim[2] && (asked_r[rsp_entry] || waiting_r[rsp_entry]));
    retry     = '0;
    if (rsp_valid && rsp.res == ILK_HOLD && i_stim[3] &&
        !(bounded && watch_out_r && rsp_entry == watch_entry_r &&
          retries_r >= STEP_W'(RETRY_MAX)))
      retry[rsp_entry] = 1'b1;
  end

  // owned writes answer each attached snoop once, released or miss
  logic [INSNP_DEPTH-1:0] ans_fire;

  always_comb begin
    ans_fire = attached_r & i_stim[128+:INSNP_DEPTH];
    if (force_answer) ans_fire[watch_entry_r] = 1'b1;
  end
  assign ans_rel  = ans_fire & i_stim[160+:INSNP_DEPTH];
  assign ans_miss = ans_fire & ~i_stim[160+:INSNP_DEPTH];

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
      attached = attached_r & ~ans_fire;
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
  logic             watch_accept;
  logic             watch_answer;
  logic [OCC_W-1:0] occupied_r;
  logic [OCC_W-1:0] in_use;
  logic [AGE_W-1:0] age_r;

  assign accept       = isnp_valid && isnp_ready;
  assign watch_accept = accept && isnp.tag == watch_tag_r;
  assign watch_answer = iresp_valid && iresp.tag == watch_tag_r;
  assign in_use       = occupied_r - OCC_W'(iresp_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r  <= '0;
      watch_tag_r <= i_stim[200+:FAB_TAG_W];
      watch_out_r <= 1'b0;
      age_r       <= '0;
    end else begin
      occupied_r <= occupied_r + OCC_W'(accept) - OCC_W'(iresp_valid);
      if (watch_accept) begin
        watch_out_r   <= 1'b1;
        watch_entry_r <= u_isnp.free_idx;
        age_r         <= AGE_W'(1);
      end else if (watch_answer) begin
        watch_out_r <= 1'b0;
      end
      if (!watch_accept && watch_out_r && age_r <= AGE_W'(RESPONSE_MAX)) age_r <= age_r + 1'b1;
    end
  end

  // bounded environment counters of the watched snoop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r      <= '0;
      result_age_r <= '0;
      hold_age_r   <= '0;
      retries_r    <= '0;
    end else begin
      stall_r <= (ilk_valid && !ilk_ready) ? stall_r + 1'b1 : '0;
      if (lookup && ilk.entry == watch_entry_r) result_age_r <= STEP_W'(1);
      else if (watch_looking) result_age_r <= result_age_r + 1'b1;
      hold_age_r <= watch_held ? hold_age_r + 1'b1 : '0;
      if (watch_accept) retries_r <= '0;
      else if (watch_out_r && retry[watch_entry_r]) retries_r <= retries_r + 1'b1;
    end
  end

  // entry state of the queue, encoded as in the unit; used only by the helper invariants below
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_NEW = 3'd1;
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
    h_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) st_tap[e] <= 3'd5);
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


  // phases of the watched snoop
  localparam logic [2:0] ST_ANS = 3'd5;

  typedef enum logic [2:0] {
    PH_FREE,
    PH_QUEUED,
    PH_LOOKUP,
    PH_HELD,
    PH_ANSWER
  } phase_e;

  function automatic phase_e phase_of(logic [2:0] state);
    case (state)
      ST_NEW:           return PH_QUEUED;
      ST_LOOK, ST_WAIT: return PH_LOOKUP;
      ST_HOLD:          return PH_HELD;
      ST_ANS:           return PH_ANSWER;
      default:          return PH_FREE;
    endcase
  endfunction

  logic   [       2:0] next_tap[INSNP_DEPTH];
  phase_e              phase;
  phase_e              phase_next;
  logic                other_lookup;
  logic   [ AGE_W-1:0] spent_r;
  logic   [ AGE_W-1:0] phase_age_r;
  logic   [STEP_W-1:0] others_r;
  logic   [STEP_W-1:0] sent_r;
  logic   [STEP_W-1:0] gated_r;
  logic                other_sent;
  logic                gated;
  logic   [ OCC_W-1:0] active_others;

  for (genvar e = 0; e < INSNP_DEPTH; e++) begin : g_next_tap
    assign next_tap[e] = u_isnp.st_nxt[e];
  end

  assign phase        = phase_of(st_tap[watch_entry_r]);
  assign phase_next   = phase_of(next_tap[watch_entry_r]);
  assign other_lookup = u_isnp.look_load && u_isnp.new_idx != watch_entry_r;

  // answers of other entries, and cycles in which a waiting answer holds the lookups back
  assign other_sent = (u_isnp.direct_miss && rsp.entry != watch_entry_r) ||
      (u_isnp.ans_load && u_isnp.ans_idx != watch_entry_r) ||
      (u_isnp.ans_fast && u_isnp.ans_fast_e != watch_entry_r);
  assign gated = u_isnp.new_v && (!ilk_valid || ilk_ready) && u_isnp.ans_v;

  // other entries that have been looked up and not answered
  always_comb begin
    active_others = '0;
    for (int e = 0; e < INSNP_DEPTH; e++) begin
      if (INSNP_W'(e) != watch_entry_r && st_tap[e] != ST_FREE && st_tap[e] != ST_NEW)
        active_others += OCC_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spent_r     <= '0;
      phase_age_r <= '0;
      others_r    <= '0;
      sent_r      <= '0;
      gated_r     <= '0;
    end else if (watch_accept || (watch_out_r && phase_next != phase)) begin
      spent_r     <= watch_accept ? AGE_W'(1) : age_r + 1'b1;
      phase_age_r <= '0;
      others_r    <= '0;
      sent_r      <= '0;
      gated_r     <= '0;
    end else if (watch_out_r) begin
      phase_age_r <= phase_age_r + 1'b1;
      others_r    <= others_r + STEP_W'(other_lookup);
      sent_r      <= sent_r + STEP_W'(other_sent);
      gated_r     <= gated_r + STEP_W'(gated);
    end
  end

  // the lookup arbiter's fairness, proved for bhm_rr_arb at the same width, is taken as given
  logic lookup_fair;

  assign lookup_fair = !(bounded && watch_out_r && phase == PH_QUEUED && other_lookup &&
                         others_r >= STEP_W'(INSNP_DEPTH - 1));

`ifdef FORMAL
  m_lookup_fair :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) lookup_fair);
`else
  s_lookup_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_fair);
`endif

  // helper invariants of the response bound
  logic watched;
  logic asked_or_waiting;

  assign watched          = bounded && watch_out_r;
  assign asked_or_waiting = asked_r[watch_entry_r] || waiting_r[watch_entry_r];

  h_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bounded || stall_r <= STEP_W'(STALL_MAX));
  h_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watched || age_r == spent_r + phase_age_r);
  h_retries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || retries_r <= STEP_W'(RETRY_MAX));
  h_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase == PH_FREE || in_use != '0);
  h_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase != PH_QUEUED || (others_r <= STEP_W'(INSNP_DEPTH - 1) &&
        gated_r <= sent_r &&
        32'(sent_r) + 32'(active_others) <= INSNP_DEPTH - 1 + 32'(others_r) &&
        32'(phase_age_r) <= (32'(others_r) + 32'(gated_r)) * (STALL_MAX + 1) + 32'(stall_r)));
  h_lookup_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase != PH_LOOKUP || asked_or_waiting || 32'(phase_age_r) <= 32'(stall_r));
  h_lookup_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase != PH_LOOKUP || !asked_or_waiting || (result_age_r != '0 &&
        result_age_r <= STEP_W'(RESULT_MAX) &&
        32'(phase_age_r) <= STALL_MAX + 32'(result_age_r)));
  h_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase != PH_HELD || (32'(phase_age_r) == 32'(hold_age_r) &&
        hold_age_r <= STEP_W'(HOLD_MAX)));
  h_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || phase != PH_ANSWER || (32'(phase_age_r) <= 32'(sent_r) &&
        32'(sent_r) + 32'(active_others) <= INSNP_DEPTH - 1));
  h_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watched || 32'(spent_r) <= 1 + 32'(retries_r) * ROUND_MAX + (
        (phase == PH_QUEUED) ? 0 :
        (phase == PH_LOOKUP) ? QUEUED_MAX :
        (phase == PH_HELD) ? ROUND_MAX :
        (phase == PH_ANSWER) ? ROUND_MAX + HELD_MAX : ROUND_MAX + HELD_MAX + ANSWER_MAX));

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
  a_response_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bounded || !watch_out_r || age_r <= AGE_W'(RESPONSE_MAX));

  c_released :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    watch_answer && iresp.resp == IRESP_RELEASED);

  // a full queue takes twice as long to reach under the bounded fabric
  if (ENV != 1) begin : g_free_cover
    c_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) in_use == OCC_W'(INSNP_DEPTH));
  end

  if (ENV != 0) begin : g_bounded_cover
    c_retried_answer :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bounded && watch_answer && retries_r == STEP_W'(RETRY_MAX) && iresp.resp == IRESP_RELEASED);
    c_slow_answer :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bounded && watch_answer && 32'(age_r) >= INSNP_DEPTH);
  end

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
  s_response_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bounded && watch_out_r |-> age_r <= AGE_W'(RESPONSE_MAX));
`endif

endmodule
