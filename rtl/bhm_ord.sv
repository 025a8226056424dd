module bhm_ord
  import bhm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // port
    input  logic       i_alloc_valid,
    input  ord_alloc_t i_alloc,
    input  logic       i_bval_valid,
    input  ord_bval_t  i_bval,
    output ord_heads_t o_heads,

    // slice sideband, one lane per slice
    input  logic     [NUM_SLICES-1:0] i_evt_valid,
    input  own_evt_t [NUM_SLICES-1:0] i_evt,
    input  logic     [NUM_SLICES-1:0] i_rel_valid,
    input  rel_req_t [NUM_SLICES-1:0] i_rel,
    output logic     [NUM_SLICES-1:0] o_rel_rsp_valid,
    output rel_rsp_t [NUM_SLICES-1:0] o_rel_rsp,
    output logic                      o_commit_valid,
    output commit_t                   o_commit
);

  localparam int PICK_GROUP = 16;
  localparam int NUM_GROUPS = ORD_DEPTH / PICK_GROUP;
  localparam int GROUP_W = $clog2(NUM_GROUPS);
  localparam int SUB_W = $clog2(PICK_GROUP);
  localparam int LOOK = PICK_GROUP;
  localparam int LOOK_W = $clog2(LOOK + 1);

  typedef logic [ORD_IDX_W-1:0] idx_t;
  typedef logic [ORD_DEPTH-1:0] vec_t;
  typedef logic [NUM_GROUPS-1:0] group_vec_t;
  typedef logic [NUM_GROUPS-1:0][SUB_W-1:0] group_first_t;
  typedef logic [GROUP_W-1:0] group_idx_t;
  typedef logic [SUB_W-1:0] sub_idx_t;
  typedef logic [NUM_GROUPS-1:0][PICK_GROUP-1:0] group_match_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [SLICE_W-1:0] slice_t;

  // what a write waits for before it commits
  typedef enum logic [1:0] {
    WAIT_ALL   = 2'd0,
    WAIT_NONE  = 2'd1,
    WAIT_CLASS = 2'd2
  } wait_e;

  // entry state
  vec_t                             alloc_r;
  vec_t                             owned_r;
  vec_t                             owned_now;
  vec_t                             owned_arrive;
  vec_t                             count_arrive;
  vec_t                             owned_arrive_nxt;
  vec_t                             owned_arrive_r;
  vec_t                             count_arrive_r;
  vec_t         [   NUM_SLICES-1:0] evt_sel;
  vec_t         [   NUM_SLICES-1:0] rel_sel;
  vec_t                             grant_sel;
  vec_t                             fire_sel;
  vec_t                             valid_r;
  vec_t                             abort_r;
  vec_t                             sent_r;
  vec_t                             counted_r;
  vec_t                             alloc_nxt;
  vec_t                             owned_nxt;
  vec_t                             valid_nxt;
  vec_t                             abort_nxt;
  vec_t                             sent_nxt;
  vec_t                             counted_nxt;

  // entry attributes and owner
  vec_t                             snoop_r;
  vec_t                             gen_r;

  // packed, so that synthesis keeps them as registers rather than memories with a write port
  // per entry
  wait_e        [    ORD_DEPTH-1:0] wait_r;
  class_t       [    ORD_DEPTH-1:0] class_r;
  slice_t       [    ORD_DEPTH-1:0] slice_r;
  trk_idx_t     [    ORD_DEPTH-1:0] trk_r;

  seq_t                             head_r;
  seq_t                             tail_r;
  seq_t                             head_nxt;

  // range writes
  vec_t                             alloc_range;
  vec_t                             bval_range;
  vec_t                             bval_live;
  vec_t                             pass_range;
  logic         [BURST_LINES_W-1:0] pass_count;
  logic         [BURST_LINES_W-1:0] pass_count_r;
  idx_t                             pass_first_r;
  wait_e                            alloc_wait;

  // head engine
  vec_t                             pass_vec;
  vec_t                             ready_vec;
  vec_t                             count_vec;
  logic         [      GROUP_W-1:0] look_group;
  logic         [      GROUP_W-1:0] look_next;
  logic         [         LOOK-1:0] look_pass;
  logic         [         LOOK-1:0] look_ready;
  logic         [         LOOK-1:0] look_count;
  logic                             lead_stop;
  logic         [        SUB_W-1:0] lead_idx;
  logic         [       LOOK_W-1:0] lead;
  logic                             head_fire;
  idx_t                             head_fire_idx;
  logic                             head_counts;

  // out-of-order candidates
  vec_t         [  NUM_CLASSES-1:0] class_match;
  vec_t                             at_class_head;
  vec_t                             ooo_req;
  logic                             cand_valid;
  idx_t                             cand_idx;
  logic                             cand_fire;
  logic                             cand_take;

  // the one message of the cycle
  logic                             fire;
  idx_t                             fire_idx;
  logic                             fire_counts;

  // releases
  logic         [   NUM_SLICES-1:0] rel_grant;
  logic         [   NUM_SLICES-1:0] rel_owned;
  logic         [   NUM_SLICES-1:0] rel_firing;
  idx_t         [   NUM_SLICES-1:0] rel_off;

  // class heads
  vec_t                             pending;
  vec_t                             upper;
  logic         [   PICK_GROUP-1:0] head_upper;
  group_match_t [  NUM_CLASSES-1:0] group_match;
  group_vec_t   [  NUM_CLASSES-1:0] upper_any_nxt;
  group_vec_t   [  NUM_CLASSES-1:0] lower_any_nxt;
  group_first_t [  NUM_CLASSES-1:0] first_nxt;
  logic         [  NUM_CLASSES-1:0] head_any_nxt;
  sub_idx_t     [  NUM_CLASSES-1:0] head_first_nxt;
  group_vec_t   [  NUM_CLASSES-1:0] upper_any_r;
  group_vec_t   [  NUM_CLASSES-1:0] lower_any_r;
  group_first_t [  NUM_CLASSES-1:0] first_r;
  logic         [  NUM_CLASSES-1:0] head_any_r;
  sub_idx_t     [  NUM_CLASSES-1:0] head_first_r;
  seq_t                             snap_head_r;
  seq_t                             snap_tail_r;
  logic         [  NUM_CLASSES-1:0] upper_group_any;
  logic         [  NUM_CLASSES-1:0] lower_group_any;
  group_idx_t   [  NUM_CLASSES-1:0] upper_group;
  group_idx_t   [  NUM_CLASSES-1:0] lower_group;
  seq_t         [  NUM_CLASSES-1:0] class_head_nxt;
  seq_t         [  NUM_CLASSES-1:0] class_head_r;

  // entries from first on, decoded by group and place in the group
  function automatic vec_t from_index(idx_t first);
    logic [NUM_GROUPS-1:0] above_high;
    logic [NUM_GROUPS-1:0] at_high;
    logic [PICK_GROUP-1:0] from_low;
    vec_t                  mask;
    for (int j = 0; j < NUM_GROUPS; j++) begin
      above_high[j] = (GROUP_W'(j) > first[ORD_IDX_W-1:SUB_W]);
      at_high[j]    = (GROUP_W'(j) == first[ORD_IDX_W-1:SUB_W]);
    end
    for (int j = 0; j < PICK_GROUP; j++) from_low[j] = (SUB_W'(j) >= first[SUB_W-1:0]);
    for (int i = 0; i < ORD_DEPTH; i++) begin
      mask[i] = above_high[i/PICK_GROUP] || (at_high[i/PICK_GROUP] && from_low[i%PICK_GROUP]);
    end
    return mask;
  endfunction

  function automatic vec_t range_mask(idx_t first, logic [BURST_LINES_W-1:0] count);
    idx_t last_excl;
    vec_t from_first;
    vec_t from_last;
    last_excl  = first + idx_t'(count);
    from_first = from_index(first);
    from_last  = from_index(last_excl);
    if (count == '0) return '0;
    return (last_excl > first) ? (from_first & ~from_last) : (from_first | ~from_last);
  endfunction

  // port requests
  always_comb begin
    alloc_range = i_alloc_valid ? range_mask(i_alloc.base[ORD_IDX_W-1:0], i_alloc.lines) : '0;
    bval_range  = i_bval_valid ? range_mask(i_bval.base[ORD_IDX_W-1:0], i_bval.lines) : '0;
    if (i_alloc.mode != ORD_STRICT && i_alloc.ro) begin
      alloc_wait = WAIT_NONE;
    end else if (i_alloc.mode == ORD_RO_IDO && i_alloc.ido) begin
      alloc_wait = WAIT_CLASS;
    end else begin
      alloc_wait = WAIT_ALL;
    end
  end

  // arriving events are decoded into entry vectors and registered, and the commit decisions see
  // them one cycle later. a release that arrives with the owned report of its write is tested
  // against the lanes directly, and a grant clears the registered report as well
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_evt_sel
    bhm_ord_select #(
        .N    (ORD_DEPTH),
        .GROUP(PICK_GROUP)
    ) u_evt_sel (
        .i_valid(i_evt_valid[s]),
        .i_idx  (i_evt[s].seq[ORD_IDX_W-1:0]),
        .o_sel  (evt_sel[s])
    );
  end

  always_comb begin
    owned_arrive = '0;
    count_arrive = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (i_evt[s].kind == OEVT_OWNED) owned_arrive |= evt_sel[s];
      if (i_evt[s].kind inside {OEVT_DONE, OEVT_FAILED}) count_arrive |= evt_sel[s];
    end
    owned_now = owned_r | owned_arrive_r;
  end

  // head engine: the two aligned groups at the head give the next LOOK entries in one read
  always_comb begin
    pass_vec = alloc_r & counted_r;
    ready_vec = alloc_r & owned_now & ~sent_r & (valid_r | abort_r);
    count_vec = snoop_r | abort_r;
    look_group = head_r[ORD_IDX_W-1-:GROUP_W];
    look_next = look_group + 1'b1;
    look_pass  = LOOK'({pass_vec[look_next*LOOK+:LOOK], pass_vec[look_group*LOOK+:LOOK]} >>
                       head_r[SUB_W-1:0]);
    look_ready = LOOK'({ready_vec[look_next*LOOK+:LOOK], ready_vec[look_group*LOOK+:LOOK]} >>
                       head_r[SUB_W-1:0]);
    look_count = LOOK'({count_vec[look_next*LOOK+:LOOK], count_vec[look_group*LOOK+:LOOK]} >>
                       head_r[SUB_W-1:0]);
  end

  // the head stops at the first entry it cannot pass
  bhm_ord_first #(
      .WIDTH(LOOK)
  ) u_lead (
      .i_vec(~look_pass),
      .o_any(lead_stop),
      .o_idx(lead_idx)
  );

  always_comb begin
    lead = lead_stop ? LOOK_W'(lead_idx) : LOOK_W'(LOOK);
    head_fire = 1'b0;
    head_counts = 1'b0;
    for (int k = 0; k < LOOK; k++) begin
      if (lead == LOOK_W'(k)) begin
        head_fire   = look_ready[k];
        head_counts = look_ready[k] && look_count[k];
      end
    end
    head_fire_idx = head_r[ORD_IDX_W-1:0] + idx_t'(lead);
    head_nxt = head_r + seq_t'(lead) + seq_t'(head_counts);
    pass_count = BURST_LINES_W'(lead) + BURST_LINES_W'(head_counts);
  end

  // writes that may commit away from the head: RO, IDO at its class head, and aborts
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_match[c] = '0;
      class_match[c][class_head_r[c][ORD_IDX_W-1:0]] = 1'b1;
    end
    for (int i = 0; i < ORD_DEPTH; i++) begin
      at_class_head[i] = class_match[class_r[i]][i] &&
                         gen_r[i] == class_head_r[class_r[i]][ORD_IDX_W];
      ooo_req[i] = alloc_r[i] && owned_now[i] && !sent_r[i] &&
                   (abort_r[i] || (valid_r[i] && (wait_r[i] == WAIT_NONE ||
                                                  (wait_r[i] == WAIT_CLASS && at_class_head[i]))));
    end
  end

  bhm_ord_pick #(
      .N    (ORD_DEPTH),
      .GROUP(PICK_GROUP)
  ) u_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ooo_req),
      .i_start(head_r[ORD_IDX_W-1-:GROUP_W]),
      .i_take (cand_take),
      .o_valid(cand_valid),
      .o_idx  (cand_idx)
  );

  // one commit or abort per cycle, the head first
  always_comb begin
    cand_fire = cand_valid && ooo_req[cand_idx] && !head_fire;
    cand_take = cand_valid && (!ooo_req[cand_idx] || !head_fire);
    fire = head_fire || cand_fire;
    fire_idx = head_fire ? head_fire_idx : cand_idx;
    fire_counts = head_fire ? head_counts : (cand_fire && (snoop_r[cand_idx] || abort_r[cand_idx]));
  end

  // release test-and-clear, refused for a write that commits in this cycle. the head commit is
  // matched by its offset from the head, so the compare does not wait for the head index add
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      rel_owned[s] = owned_now[i_rel[s].seq[ORD_IDX_W-1:0]];
      for (int l = 0; l < NUM_SLICES; l++) begin
        if (i_evt_valid[l] && i_evt[l].kind == OEVT_OWNED &&
            i_evt[l].seq[ORD_IDX_W-1:0] == i_rel[s].seq[ORD_IDX_W-1:0]) begin
          rel_owned[s] = 1'b1;
        end
      end
      rel_off[s] = i_rel[s].seq[ORD_IDX_W-1:0] - head_r[ORD_IDX_W-1:0];
      rel_firing[s] = (head_fire && rel_off[s] == idx_t'(lead)) ||
                      (cand_fire && cand_idx == i_rel[s].seq[ORD_IDX_W-1:0]);
      rel_grant[s] = i_rel_valid[s] && rel_owned[s] && !sent_r[i_rel[s].seq[ORD_IDX_W-1:0]] &&
                     !rel_firing[s];
    end
  end

  // entry selects of the grants and of the commit
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rel_sel
    bhm_ord_select #(
        .N    (ORD_DEPTH),
        .GROUP(PICK_GROUP)
    ) u_rel_sel (
        .i_valid(rel_grant[s]),
        .i_idx  (i_rel[s].seq[ORD_IDX_W-1:0]),
        .o_sel  (rel_sel[s])
    );
  end

  bhm_ord_select #(
      .N    (ORD_DEPTH),
      .GROUP(PICK_GROUP)
  ) u_fire_sel (
      .i_valid(fire),
      .i_idx  (fire_idx),
      .o_sel  (fire_sel)
  );

  // entry state update
  always_comb begin
    // entries the head passed are freed a cycle later, off the head path. they are counted, so
    // no decision reads them in between
    pass_range = range_mask(pass_first_r, pass_count_r);
    alloc_nxt  = (alloc_r & ~pass_range) | alloc_range;

    grant_sel  = '0;
    for (int s = 0; s < NUM_SLICES; s++) grant_sel |= rel_sel[s];

    // a failed line can be passed and freed before its burst is validated, so the validation
    // sets only the entries still allocated. the room test of the port keeps a freed entry from
    // being allocated again until then
    bval_live        = bval_range & alloc_r;

    owned_nxt        = ((owned_r & ~alloc_range) | owned_arrive_r) & ~grant_sel;
    owned_arrive_nxt = owned_arrive & ~grant_sel;
    valid_nxt        = (valid_r & ~alloc_range) | (i_bval.ok ? bval_live : '0);
    abort_nxt        = (abort_r & ~alloc_range) | (i_bval.ok ? '0 : bval_live);
    sent_nxt         = (sent_r & ~alloc_range) | fire_sel;
    counted_nxt      = (counted_r & ~alloc_range) | count_arrive_r | (fire_counts ? fire_sel : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r   <= '0;
      owned_r   <= '0;
      owned_arrive_r <= '0;
      count_arrive_r <= '0;
      valid_r   <= '0;
      abort_r   <= '0;
      sent_r    <= '0;
      counted_r <= '0;
      head_r    <= '0;
      pass_count_r <= '0;
      pass_first_r <= '0;
      tail_r    <= '0;
    end else begin
      alloc_r   <= alloc_nxt;
      owned_r   <= owned_nxt;
      owned_arrive_r <= owned_arrive_nxt;
      count_arrive_r <= count_arrive;
      valid_r   <= valid_nxt;
      abort_r   <= abort_nxt;
      sent_r    <= sent_nxt;
      counted_r <= counted_nxt;
      head_r    <= head_nxt;
      pass_count_r <= pass_count;
      pass_first_r <= head_r[ORD_IDX_W-1:0];
      if (i_alloc_valid) tail_r <= i_alloc.base + seq_t'(i_alloc.lines);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ORD_DEPTH; i++) begin
      if (alloc_range[i]) begin
        snoop_r[i] <= i_alloc.snoop;
        gen_r[i]   <= (idx_t'(i) >= i_alloc.base[ORD_IDX_W-1:0]) ? i_alloc.base[ORD_IDX_W] :
                                                                   !i_alloc.base[ORD_IDX_W];
        wait_r[i] <= alloc_wait;
        class_r[i] <= i_alloc.class_id;
      end
    end
    for (int i = 0; i < ORD_DEPTH; i++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (owned_arrive[i] && evt_sel[s][i]) begin
          slice_r[i] <= i_evt[s].slice;
          trk_r[i]   <= i_evt[s].trk;
        end
      end
    end
  end

  // class heads: a two-stage search from the head, first within groups, then over the groups.
  // the result lags the state by two cycles, which only delays an IDO commit or read
  always_comb begin
    for (int i = 0; i < ORD_DEPTH; i++) begin
      pending[i] = alloc_r[i] && !counted_r[i];
      upper[i]   = (idx_t'(i) >= head_r[ORD_IDX_W-1:0]);
    end
    for (int j = 0; j < PICK_GROUP; j++) head_upper[j] = (SUB_W'(j) >= head_r[SUB_W-1:0]);
  end

  // one first-set search per group serves both sides of the head, because a group below the
  // head holds only lower entries, a group above it only upper ones, and in the head group the
  // lower entries come first. only the upper part of the head group is searched on its own
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_search
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      always_comb begin
        for (int j = 0; j < PICK_GROUP; j++) begin
          group_match[c][g][j] = pending[g*PICK_GROUP+j] && class_r[g*PICK_GROUP+j] == CLASS_W'(c);
        end
        upper_any_nxt[c][g] = (group_match[c][g] & upper[g*PICK_GROUP+:PICK_GROUP]) != '0;
        lower_any_nxt[c][g] = (group_match[c][g] & ~upper[g*PICK_GROUP+:PICK_GROUP]) != '0;
      end

      bhm_ord_first #(
          .WIDTH(PICK_GROUP)
      ) u_first (
          .i_vec(group_match[c][g]),
          /* verilator lint_off PINCONNECTEMPTY */
          // the group flags above split the entries at the head
          .o_any(),
          /* verilator lint_on PINCONNECTEMPTY */
          .o_idx(first_nxt[c][g])
      );
    end

    bhm_ord_first #(
        .WIDTH(PICK_GROUP)
    ) u_head (
        .i_vec(group_match[c][head_r[ORD_IDX_W-1-:GROUP_W]] & head_upper),
        .o_any(head_any_nxt[c]),
        .o_idx(head_first_nxt[c])
    );

    bhm_ord_first #(
        .WIDTH(NUM_GROUPS)
    ) u_upper_group (
        .i_vec(upper_any_r[c]),
        .o_any(upper_group_any[c]),
        .o_idx(upper_group[c])
    );

    bhm_ord_first #(
        .WIDTH(NUM_GROUPS)
    ) u_lower_group (
        .i_vec(lower_any_r[c]),
        .o_any(lower_group_any[c]),
        .o_idx(lower_group[c])
    );
  end

  // an upper entry in the head group makes it the first upper group
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (upper_group_any[c]) begin
        class_head_nxt[c] = {
          snap_head_r[ORD_IDX_W],
          upper_group[c],
          head_any_r[c] ? head_first_r[c] : first_r[c][upper_group[c]]
        };
      end else if (lower_group_any[c]) begin
        class_head_nxt[c] = {!snap_head_r[ORD_IDX_W], lower_group[c], first_r[c][lower_group[c]]};
      end else begin
        class_head_nxt[c] = snap_tail_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_any_r  <= '0;
      lower_any_r  <= '0;
      head_any_r   <= '0;
      snap_head_r  <= '0;
      snap_tail_r  <= '0;
      class_head_r <= '0;
    end else begin
      upper_any_r  <= upper_any_nxt;
      lower_any_r  <= lower_any_nxt;
      head_any_r   <= head_any_nxt;
      snap_head_r  <= head_r;
      snap_tail_r  <= tail_r;
      class_head_r <= class_head_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    first_r      <= first_nxt;
    head_first_r <= head_first_nxt;
  end

  assign o_heads.head       = head_r;
  assign o_heads.class_head = class_head_r;

  // messages leave through registers, commit and release answer with equal latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_commit_valid  <= 1'b0;
      o_rel_rsp_valid <= '0;
    end else begin
      o_commit_valid  <= fire;
      o_rel_rsp_valid <= i_rel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_commit.kind  <= abort_r[fire_idx] ? CMT_ABORT : CMT_COMMIT;
    o_commit.slice <= slice_r[fire_idx];
    o_commit.trk   <= trk_r[fire_idx];
    for (int s = 0; s < NUM_SLICES; s++) begin
      o_rel_rsp[s].trk     <= i_rel[s].trk;
      o_rel_rsp[s].granted <= rel_grant[s];
    end
  end

  // the head engine and the class heads split an index into a group and a place in it
  if ((1 << ORD_IDX_W) != ORD_DEPTH || (1 << SUB_W) != PICK_GROUP || NUM_GROUPS < 2)
  begin : g_size_check
    $error("the ordering window must fill two or more groups of a power of two");
  end

`ifndef SYNTHESIS
  seq_t window_used;
  assign window_used = tail_r - head_r;

  a_reset_idle :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_commit_valid && o_rel_rsp_valid == '0)
  else $error("message sent during reset");
  a_alloc_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> i_alloc.base == tail_r && i_alloc.lines != '0 &&
                      int'(i_alloc.lines) <= BURST_LINES_MAX)
  else $error("ord alloc not at the tail");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (alloc_range & alloc_r & ~pass_range) == '0)
  else $error("ord alloc over a live entry");
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_used <= seq_t'(ORD_DEPTH))
  else $error("ord window overrun");
  a_bval_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bval_valid |-> (bval_live & (valid_r | abort_r)) == '0)
  else $error("burst validation for entries not waiting for it");
  a_bval_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bval_valid |-> seq_t'(tail_r - i_bval.base) >= seq_t'(i_bval.lines) &&
                     seq_t'(tail_r - i_bval.base) <= seq_t'(ORD_DEPTH))
  else $error("burst validation outside the ordering window");
  a_fire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> alloc_r[fire_idx] && owned_now[fire_idx] && !sent_r[fire_idx] &&
             (valid_r[fire_idx] || abort_r[fire_idx]))
  else $error("commit of a write not owned or not validated");

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lane_checks
    a_evt_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid[s] |-> i_evt[s].port == PORT_W'(PORT) && alloc_r[i_evt[s].seq[ORD_IDX_W-1:0]] &&
                         gen_r[i_evt[s].seq[ORD_IDX_W-1:0]] == i_evt[s].seq[ORD_IDX_W])
    else $error("ownership event for an entry not allocated");
    a_owned_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid[s] && i_evt[s].kind == OEVT_OWNED |->
        !owned_r[i_evt[s].seq[ORD_IDX_W-1:0]] && !sent_r[i_evt[s].seq[ORD_IDX_W-1:0]] &&
        !counted_r[i_evt[s].seq[ORD_IDX_W-1:0]])
    else $error("owned event for an owned or finished write");
    a_done_nosnoop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid[s] && i_evt[s].kind == OEVT_DONE |->
        sent_r[i_evt[s].seq[ORD_IDX_W-1:0]] && !abort_r[i_evt[s].seq[ORD_IDX_W-1:0]] &&
        !snoop_r[i_evt[s].seq[ORD_IDX_W-1:0]] && !counted_r[i_evt[s].seq[ORD_IDX_W-1:0]])
    else $error("done event for a write that is not a committed non-snooped write");
    a_failed_unowned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid[s] && i_evt[s].kind == OEVT_FAILED |->
        !owned_r[i_evt[s].seq[ORD_IDX_W-1:0]] && !sent_r[i_evt[s].seq[ORD_IDX_W-1:0]] &&
        !counted_r[i_evt[s].seq[ORD_IDX_W-1:0]])
    else $error("failed event for an owned or finished write");
    a_evt_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid[s] |-> i_evt[s].kind inside {OEVT_OWNED, OEVT_DONE, OEVT_FAILED})
    else $error("unknown ownership event");
    a_rel_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[s] && owned_r[i_rel[s].seq[ORD_IDX_W-1:0]] |->
        slice_r[i_rel[s].seq[ORD_IDX_W-1:0]] == i_rel[s].slice &&
        trk_r[i_rel[s].seq[ORD_IDX_W-1:0]] == i_rel[s].trk)
    else $error("release request from a tracker that does not own the write");
    // a release that crossed its commit can arrive after the head has freed the entry; it is
    // refused like any release of a committed write
    a_rel_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[s] && alloc_r[i_rel[s].seq[ORD_IDX_W-1:0]] |->
        rel_owned[s] || sent_r[i_rel[s].seq[ORD_IDX_W-1:0]])
    else $error("release request for a write that is neither owned nor committed");
    a_rel_firing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[s] |-> rel_firing[s] == (fire && fire_idx == i_rel[s].seq[ORD_IDX_W-1:0]))
    else $error("release test disagrees with the commit of the cycle");
    a_rel_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[s] |-> i_rel[s].port == PORT_W'(PORT))
    else $error("release request routed to another port");
    a_grant_no_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_grant[s] |-> !(fire && fire_idx == i_rel[s].seq[ORD_IDX_W-1:0]))
    else $error("release granted to a committing write");
  end
`endif

endmodule
