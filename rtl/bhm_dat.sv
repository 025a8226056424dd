module bhm_dat
  import bhm_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input ord_heads_t i_heads,

    // line table allocation from the port
    output logic                     o_alloc_ready,
    output logic      [RD_IDX_W-1:0] o_alloc_idx,
    input  logic                     i_alloc_valid,
    input  rd_alloc_t                i_alloc,

    // slices through the crossbar
    input  logic   i_place_valid,
    input  place_t i_place,
    output logic   o_pull_valid,
    input  logic   i_pull_ready,
    output pull_t  o_pull,
    input  logic   i_pdata_valid,
    input  pdata_t i_pdata,

    // lines to the port in per-ID order
    output logic        o_deliver_valid,
    input  logic        i_deliver_ready,
    output rd_deliver_t o_deliver
);

  localparam int SLOTS = RD_LINES * 3 / 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int FREE_W = $clog2(SLOTS + 1);
  localparam int BUF_W = STRB_W + DATA_W;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int SWEEP_LANES = RD_LINES / 4;
  localparam int SWEEP_PHASES = RD_LINES / SWEEP_LANES;
  localparam int SWEEP_W = $clog2(SWEEP_PHASES);
  localparam int PICK_GROUP = 16;
  localparam int NUM_PICK_GROUPS = RD_LINES / PICK_GROUP;
  localparam int PICK_GROUP_W = $clog2(NUM_PICK_GROUPS);

  typedef logic [RD_IDX_W-1:0] idx_t;
  typedef logic [RD_LINES-1:0] vec_t;
  typedef logic [AXI_ID_W-1:0] id_t;
  typedef seq_t [SWEEP_LANES-1:0] lane_point_t;
  typedef logic [SWEEP_LANES-1:0] lane_ido_t;
  typedef logic [SWEEP_LANES-1:0][CLASS_W-1:0] lane_class_t;

  // line state
  vec_t                                        valid_r;
  vec_t                                        pfront_r;
  vec_t                                        pdone_r;
  vec_t                                        dfront_r;
  vec_t                                        ddone_r;
  vec_t                                        placed_r;
  vec_t                                        zero_r;
  vec_t                                        pulled_r;
  vec_t                                        have_r;
  vec_t                                        repull_r;
  vec_t                                        passed_r;
  vec_t                                        has_next_r;
  vec_t                                        valid_nxt;
  vec_t                                        pfront_nxt;
  vec_t                                        pdone_nxt;
  vec_t                                        dfront_nxt;
  vec_t                                        ddone_nxt;
  vec_t                                        placed_nxt;
  vec_t                                        zero_nxt;
  vec_t                                        pulled_nxt;
  vec_t                                        have_nxt;
  vec_t                                        repull_nxt;
  vec_t                                        passed_nxt;
  vec_t                                        has_next_nxt;

  // line attributes
  idx_t                                        next_r         [RD_LINES];
  id_t                                         id_r           [RD_LINES];
  logic        [ BURST_TAG_W-1:0]              burst_r        [RD_LINES];
  vec_t                                        last_r;
  seq_t                                        point_r        [RD_LINES];
  vec_t                                        ido_r;
  logic        [     CLASS_W-1:0]              class_r        [RD_LINES];
  axi_resp_e                                   resp_r         [RD_LINES];
  logic        [     SLICE_W-1:0]              slice_r        [RD_LINES];
  trk_idx_t                                    trk_r          [RD_LINES];

  // per-ID tails
  idx_t                                        id_tail_r      [ NUM_IDS];
  logic        [     NUM_IDS-1:0]              id_live_r;
  logic        [     NUM_IDS-1:0]              id_live_nxt;

  // free lines
  logic        [      RD_IDX_W:0]              init_cnt_r;
  logic                                        alloc_have_r;
  idx_t                                        alloc_idx_r;
  logic                                        alloc_fire;
  logic                                        refill;
  logic                                        fifo_pop;
  logic                                        fifo_empty;
  idx_t                                        fifo_head;
  logic                                        fifo_full;
  logic        [      RD_IDX_W:0]              fifo_count;

  // allocation and linking
  idx_t                                        new_idx;
  id_t                                         new_id;
  idx_t                                        new_tail;
  logic                                        new_linked;
  logic                                        new_pfront;
  logic                                        new_dfront;
  logic                                        new_passed;

  // free at the deliver handshake
  logic                                        free_fire;
  idx_t                                        free_idx;

  // ordering point checks
  logic        [     SWEEP_W-1:0]              sweep_r;
  vec_t                                        sweep_hit;
  seq_t        [ SWEEP_LANES-1:0]              sweep_point;
  logic        [ SWEEP_LANES-1:0]              sweep_ido;
  logic        [ SWEEP_LANES-1:0][CLASS_W-1:0] sweep_class;
  logic        [ SWEEP_LANES-1:0]              lane_hit;
  lane_point_t [SWEEP_PHASES-1:0]              phase_point;
  lane_ido_t   [SWEEP_PHASES-1:0]              phase_ido;
  lane_class_t [SWEEP_PHASES-1:0]              phase_class;

  // return buffer slots
  logic        [       SLOTS-1:0]              slot_busy_r;
  logic        [       SLOTS-1:0]              slot_busy_nxt;
  logic        [      SLOT_W-1:0]              slot_of_r      [RD_LINES];
  logic        [      FREE_W-1:0]              slot_free_r;
  logic                                        rel_data_r;
  logic                                        rel_disp_r;
  logic        [      SLOT_W-1:0]              rel_data_slot_r;
  logic        [      SLOT_W-1:0]              rel_disp_slot_r;
  logic        [      FREE_W-1:0]              slot_free_nxt;
  logic                                        slot_one;
  logic                                        slot_two;
  logic        [      SLOT_W-1:0]              slot_pick;
  vec_t                                        slot_ok;

  // pull stage
  vec_t                                        wait_ok;
  vec_t                                        pull_ok;
  logic                                        chain_pull;
  logic                                        pcand_pull;
  vec_t                                        pass_ok;
  vec_t                                        pull_req;
  logic                                        pull_load;
  logic                                        chain_valid_r;
  idx_t                                        chain_idx_r;
  logic                                        chain_go;
  logic                                        pcand_valid;
  idx_t                                        pcand_idx;
  logic                                        pcand_go;
  logic                                        pcand_take;
  logic                                        pact;
  idx_t                                        pact_idx;
  logic                                        pact_pull;
  logic        [     SLICE_W-1:0]              pact_slice;
  trk_idx_t                                    pact_trk;
  logic                                        pact_front;
  logic                                        pact_has_next;
  idx_t                                        pact_next;
  logic        [PICK_GROUP_W-1:0]              ppick_start_r;

  // pulled data, registered at the input
  logic                                        pdata_v_r;
  pdata_t                                      pdata_r;
  logic                                        pdata_data;
  logic                                        pdata_refetch;
  idx_t                                        pdata_idx;
  logic        [      SLOT_W-1:0]              pdata_slot;

  // dispatch stage
  vec_t                                        disp_ok;
  logic                                        dchain_valid_r;
  idx_t                                        dchain_idx_r;
  logic                                        dcand_valid;
  idx_t                                        dcand_idx;
  logic                                        dcand_take;
  logic                                        out_room;
  logic                                        ram_room;
  logic                                        bypass_disp;
  logic                                        dchain_go;
  logic                                        dcand_go;
  logic                                        disp;
  idx_t                                        disp_idx;
  logic                                        disp_ram;
  logic                                        disp_has_next;
  idx_t                                        disp_next;
  logic        [      SLOT_W-1:0]              disp_slot;
  logic        [      SLOT_W-1:0]              dchain_slot;
  logic        [      SLOT_W-1:0]              dcand_slot;
  logic                                        disp_now;
  logic        [PICK_GROUP_W-1:0]              dpick_start_r;

  // line selects, one for each event that changes a line's state
  localparam int SEL_NEW = 0;
  localparam int SEL_TAIL = 1;
  localparam int SEL_FREE = 2;
  localparam int SEL_PLACE = 3;
  localparam int SEL_PACT = 4;
  localparam int SEL_PNEXT = 5;
  localparam int SEL_PDATA = 6;
  localparam int SEL_DISP = 7;
  localparam int SEL_DNEXT = 8;
  localparam int NUM_SELECTS = 9;

  logic        [NUM_SELECTS-1:0] sel_valid;
  idx_t        [NUM_SELECTS-1:0] sel_idx;
  vec_t        [NUM_SELECTS-1:0] sel_line;

  // return buffer and output queue
  logic                          ram_wr;
  logic        [      BUF_W-1:0] ram_rd_data;
  logic                          ram_push_r;
  idx_t                          ram_idx_r;
  logic                          push;
  rd_deliver_t                   push_line;
  logic                          pop;
  logic                          out_valid_r;
  rd_deliver_t                   out_r;
  logic                          skid_valid_r;
  rd_deliver_t                   skid_r;

  // the class head is compared only while the head is behind the point, so it cannot lap it
  function automatic logic point_reached(ord_heads_t heads, seq_t point, logic ido,
                                         logic [CLASS_W-1:0] class_id);
    return !seq_before(heads.head, point) ||
        (ido && !seq_before(heads.class_head[class_id], point));
  endfunction

  // free line supply: every index once after reset, then the lines returned at delivery
  assign alloc_fire = i_alloc_valid && alloc_have_r;
  assign refill     = !alloc_have_r || alloc_fire;
  assign fifo_pop   = refill && init_cnt_r[RD_IDX_W] && !fifo_empty;

  // index 0 is offered from reset on, so a line can be taken in the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_cnt_r   <= (RD_IDX_W + 1)'(1);
      alloc_have_r <= 1'b1;
      alloc_idx_r  <= '0;
    end else if (refill) begin
      if (!init_cnt_r[RD_IDX_W]) begin
        init_cnt_r   <= init_cnt_r + 1'b1;
        alloc_have_r <= 1'b1;
        alloc_idx_r  <= init_cnt_r[RD_IDX_W-1:0];
      end else begin
        alloc_have_r <= !fifo_empty;
        alloc_idx_r  <= fifo_head;
      end
    end
  end

  // ready is held low while reset is asserted, as every ready of the block is
  assign o_alloc_ready = alloc_have_r && i_rst_n;
  assign o_alloc_idx   = alloc_idx_r;

  bhm_fifo #(
      .WIDTH(RD_IDX_W),
      .DEPTH(RD_LINES)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (free_fire),
      .i_data (free_idx),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // allocation: append to the ID's list, or start it
  always_comb begin
    new_idx = i_alloc.rd_idx;
    new_id = i_alloc.id;
    new_tail = id_tail_r[new_id];
    new_linked = id_live_r[new_id] && !(free_fire && free_idx == new_tail);
    new_pfront = !new_linked || pdone_r[new_tail] ||
                 (pact && pfront_r[new_tail] && pact_idx == new_tail);
    new_dfront = !new_linked || ddone_r[new_tail] || (disp && disp_idx == new_tail);
    new_passed = point_reached(i_heads, i_alloc.point, i_alloc.ido, i_alloc.class_id);
  end

  assign free_fire = o_deliver_valid && i_deliver_ready;
  assign free_idx  = o_deliver.rd_idx;

  // return buffer slots, the last free one kept for a line that is next to deliver. the free
  // count is a register, which keeps the slot search off the pull path
  always_comb begin
    slot_pick = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (!slot_busy_r[k]) slot_pick = SLOT_W'(k);
    end
    slot_one = slot_free_r != '0;
    slot_two = slot_free_r > FREE_W'(1);
    for (int i = 0; i < RD_LINES; i++) begin
      slot_ok[i] = slot_two || (slot_one && dfront_r[i]);
    end
  end

  // pull stage: the next line of the last pull first, then the pick. a line is pulled once it is
  // placed, whether or not its data has arrived, and the slice holds the pull until it can answer.
  // the flags of the chained and picked lines are looked up in parallel with the choice
  always_comb begin
    for (int i = 0; i < RD_LINES; i++) begin
      wait_ok[i] = valid_r[i] && placed_r[i] && !pulled_r[i] &&
                   ((pfront_r[i] && passed_r[i]) || repull_r[i]);
      pass_ok[i] = valid_r[i] && pfront_r[i] && passed_r[i] && zero_r[i];
    end
    pull_ok = wait_ok & slot_ok;
    pull_req = pull_ok | pass_ok;
    pull_load = !o_pull_valid || i_pull_ready;

    chain_pull = wait_ok[chain_idx_r] && (slot_two || (slot_one && dfront_r[chain_idx_r]));
    pcand_pull = wait_ok[pcand_idx] && (slot_two || (slot_one && dfront_r[pcand_idx]));
    chain_go = chain_valid_r && (pass_ok[chain_idx_r] || (pull_load && chain_pull));
    pcand_go = !chain_go && pcand_valid && (pass_ok[pcand_idx] || (pull_load && pcand_pull));
    pcand_take = pcand_valid && (pcand_go || !(pass_ok[pcand_idx] || pcand_pull));

    pact = chain_go || pcand_go;
    pact_idx = chain_go ? chain_idx_r : pcand_idx;
    if (chain_go) begin
      pact_pull     = !zero_r[chain_idx_r];
      pact_front    = pfront_r[chain_idx_r];
      pact_has_next = has_next_r[chain_idx_r];
    end else begin
      pact_pull     = !zero_r[pcand_idx];
      pact_front    = pfront_r[pcand_idx];
      pact_has_next = has_next_r[pcand_idx];
    end
    pact_slice = slice_r[pact_idx];
    pact_trk   = trk_r[pact_idx];
    pact_next  = next_r[pact_idx];
  end

  bhm_ord_pick #(
      .N    (RD_LINES),
      .GROUP(PICK_GROUP)
  ) u_pull_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (pull_req),
      .i_start(ppick_start_r),
      .i_take (pcand_take),
      .o_valid(pcand_valid),
      .o_idx  (pcand_idx)
  );

  // pulled data. the answer is registered before the slot lookup, which keeps the crossbar
  // output off the slot index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pdata_v_r <= 1'b0;
    end else begin
      pdata_v_r <= i_pdata_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pdata_valid) pdata_r <= i_pdata;
  end

  always_comb begin
    pdata_idx     = pdata_r.rd_idx;
    pdata_slot    = slot_of_r[pdata_idx];
    pdata_refetch = pdata_v_r && pdata_r.refetch;
    pdata_data    = pdata_v_r && !pdata_r.refetch;
  end

  // dispatch stage: one line per cycle into the output queue, in per-ID order. a line without
  // data leaves only after its pull turn has passed, so the pull turn is never freed with it.
  // a failed line comes back as an answer like a data line
  always_comb begin
    pop      = o_deliver_valid && i_deliver_ready;
    out_room = !ram_push_r && (!skid_valid_r || pop);
    ram_room = (2'(out_valid_r) + 2'(skid_valid_r) + 2'(ram_push_r) - 2'(pop)) <= 2'd1;
    for (int i = 0; i < RD_LINES; i++) begin
      disp_ok[i] = valid_r[i] && dfront_r[i] && !ddone_r[i] && pdone_r[i] &&
                   (have_r[i] || zero_r[i]);
    end

    bypass_disp = pdata_data && dfront_r[pdata_idx] && out_room;
    dchain_go = !bypass_disp && dchain_valid_r && disp_ok[dchain_idx_r] &&
                (zero_r[dchain_idx_r] ? out_room : ram_room);
    dcand_go = !bypass_disp && !dchain_go && dcand_valid && disp_ok[dcand_idx] &&
               (zero_r[dcand_idx] ? out_room : ram_room);
    dcand_take = dcand_valid && (dcand_go || !disp_ok[dcand_idx]);

    disp = bypass_disp || dchain_go || dcand_go;
    disp_idx = bypass_disp ? pdata_idx : dchain_go ? dchain_idx_r : dcand_idx;
    disp_ram = (dchain_go && !zero_r[dchain_idx_r]) || (dcand_go && !zero_r[dcand_idx]);

    // the slots of both candidates are looked up before the choice, which keeps the deliver
    // ready input off the slot index
    dchain_slot = slot_of_r[dchain_idx_r];
    dcand_slot = slot_of_r[dcand_idx];

    disp_has_next = has_next_r[disp_idx];
    disp_next = next_r[disp_idx];
    disp_slot = dchain_go ? dchain_slot : dcand_slot;
    disp_now = disp && !disp_ram;
    ram_wr = pdata_data && !bypass_disp;
  end

  bhm_ord_pick #(
      .N    (RD_LINES),
      .GROUP(PICK_GROUP)
  ) u_disp_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (disp_ok),
      .i_start(dpick_start_r),
      .i_take (dcand_take),
      .o_valid(dcand_valid),
      .o_idx  (dcand_idx)
  );

  // line state update, each event applied through one shared line select
  always_comb begin
    sel_valid[SEL_NEW]   = alloc_fire;
    sel_idx[SEL_NEW]     = new_idx;
    sel_valid[SEL_TAIL]  = alloc_fire && new_linked;
    sel_idx[SEL_TAIL]    = new_tail;
    sel_valid[SEL_FREE]  = free_fire;
    sel_idx[SEL_FREE]    = free_idx;
    sel_valid[SEL_PLACE] = i_place_valid;
    sel_idx[SEL_PLACE]   = i_place.rd_idx;
    sel_valid[SEL_PACT]  = pact;
    sel_idx[SEL_PACT]    = pact_idx;
    sel_valid[SEL_PNEXT] = pact && pact_front && pact_has_next;
    sel_idx[SEL_PNEXT]   = pact_next;
    sel_valid[SEL_PDATA] = pdata_v_r;
    sel_idx[SEL_PDATA]   = pdata_idx;
    sel_valid[SEL_DISP]  = disp;
    sel_idx[SEL_DISP]    = disp_idx;
    sel_valid[SEL_DNEXT] = disp && disp_has_next;
    sel_idx[SEL_DNEXT]   = disp_next;
  end

  for (genvar e = 0; e < NUM_SELECTS; e++) begin : g_sel
    bhm_ord_select #(
        .N    (RD_LINES),
        .GROUP(PICK_GROUP)
    ) u_sel (
        .i_valid(sel_valid[e]),
        .i_idx  (sel_idx[e]),
        .o_sel  (sel_line[e])
    );
  end

  always_comb begin
    vec_t new_sel;
    vec_t tail_sel;
    vec_t free_sel;
    vec_t place_sel;
    vec_t pact_sel;
    vec_t pnext_sel;
    vec_t pdata_sel;
    vec_t disp_sel;
    vec_t dnext_sel;
    vec_t front_pass;
    vec_t pull_set;

    new_sel = sel_line[SEL_NEW];
    tail_sel = sel_line[SEL_TAIL];
    free_sel = sel_line[SEL_FREE];
    place_sel = sel_line[SEL_PLACE];
    pact_sel = sel_line[SEL_PACT];
    pnext_sel = sel_line[SEL_PNEXT];
    pdata_sel = sel_line[SEL_PDATA];
    disp_sel = sel_line[SEL_DISP];
    dnext_sel = sel_line[SEL_DNEXT];

    front_pass = pact_front ? pact_sel : '0;
    pull_set = pact_pull ? pact_sel : '0;

    valid_nxt = (valid_r & ~free_sel) | new_sel;
    pfront_nxt = (pfront_r & ~front_pass & ~new_sel) | pnext_sel | (new_pfront ? new_sel : '0);
    pdone_nxt = (pdone_r | front_pass) & ~new_sel;
    dfront_nxt = (dfront_r & ~disp_sel & ~new_sel) | dnext_sel | (new_dfront ? new_sel : '0);
    ddone_nxt = (ddone_r | disp_sel) & ~new_sel;
    placed_nxt = (placed_r | place_sel) & ~new_sel;
    zero_nxt = (zero_r & ~new_sel) | (i_alloc.local_only ? new_sel : '0);
    pulled_nxt = (pulled_r | pull_set) & ~pdata_sel & ~new_sel;
    have_nxt = (have_r | (ram_wr ? pdata_sel : '0)) & ~disp_sel & ~new_sel;
    repull_nxt = (repull_r & ~pull_set & ~new_sel) | (pdata_refetch ? pdata_sel : '0);
    passed_nxt = ((passed_r | (valid_r & sweep_hit)) & ~new_sel) | (new_passed ? new_sel : '0);
    has_next_nxt = (has_next_r & ~new_sel) | tail_sel;

    id_live_nxt = id_live_r;
    if (free_fire && !has_next_r[free_idx]) id_live_nxt[id_r[free_idx]] = 1'b0;
    if (alloc_fire) id_live_nxt[new_id] = 1'b1;

    // a slot is released a cycle after its line leaves, from registers, which keeps the dispatch
    // decision and its deliver ready off the slot decode
    slot_busy_nxt = slot_busy_r;
    if (pact && pact_pull) slot_busy_nxt[slot_pick] = 1'b1;
    if (rel_data_r) slot_busy_nxt[rel_data_slot_r] = 1'b0;
    if (rel_disp_r) slot_busy_nxt[rel_disp_slot_r] = 1'b0;
    slot_free_nxt = slot_free_r - FREE_W'(pact && pact_pull) + FREE_W'(rel_data_r) +
                    FREE_W'(rel_disp_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= '0;
      pfront_r       <= '0;
      pdone_r        <= '0;
      dfront_r       <= '0;
      ddone_r        <= '0;
      placed_r       <= '0;
      zero_r         <= '0;
      pulled_r       <= '0;
      have_r         <= '0;
      repull_r       <= '0;
      passed_r       <= '0;
      has_next_r     <= '0;
      id_live_r      <= '0;
      slot_busy_r    <= '0;
      slot_free_r    <= FREE_W'(SLOTS);
      rel_data_r     <= 1'b0;
      rel_disp_r     <= 1'b0;
      chain_valid_r  <= 1'b0;
      dchain_valid_r <= 1'b0;
      sweep_r        <= '0;
      ppick_start_r  <= '0;
      dpick_start_r  <= '0;
    end else begin
      valid_r        <= valid_nxt;
      pfront_r       <= pfront_nxt;
      pdone_r        <= pdone_nxt;
      dfront_r       <= dfront_nxt;
      ddone_r        <= ddone_nxt;
      placed_r       <= placed_nxt;
      zero_r         <= zero_nxt;
      pulled_r       <= pulled_nxt;
      have_r         <= have_nxt;
      repull_r       <= repull_nxt;
      passed_r       <= passed_nxt;
      has_next_r     <= has_next_nxt;
      id_live_r      <= id_live_nxt;
      slot_busy_r    <= slot_busy_nxt;
      slot_free_r    <= slot_free_nxt;
      rel_data_r     <= pdata_refetch || bypass_disp;
      rel_disp_r     <= disp_ram;
      chain_valid_r  <= pact && pact_front && pact_has_next;
      dchain_valid_r <= disp && disp_has_next;
      sweep_r        <= sweep_r + 1'b1;
      if (pcand_take) ppick_start_r <= ppick_start_r + 1'b1;
      if (dcand_take) dpick_start_r <= dpick_start_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_data_slot_r <= pdata_slot;
    rel_disp_slot_r <= disp_slot;
  end

  always_ff @(posedge i_clk) begin
    if (pact && pact_pull) slot_of_r[pact_idx] <= slot_pick;
    chain_idx_r  <= pact_next;
    dchain_idx_r <= disp_next;
    if (alloc_fire) begin
      id_r[new_idx]     <= new_id;
      burst_r[new_idx]  <= i_alloc.burst;
      last_r[new_idx]   <= i_alloc.last;
      point_r[new_idx]  <= i_alloc.point;
      ido_r[new_idx]    <= i_alloc.ido;
      class_r[new_idx]  <= i_alloc.class_id;
      resp_r[new_idx]   <= i_alloc.local_only ? i_alloc.resp : RESP_OKAY;
      id_tail_r[new_id] <= new_idx;
      if (new_linked) next_r[new_tail] <= new_idx;
    end
    if (i_place_valid) begin
      slice_r[i_place.rd_idx] <= i_place.slice;
      trk_r[i_place.rd_idx]   <= i_place.trk;
    end
    if (pdata_data) resp_r[pdata_idx] <= pdata_r.resp;
  end

  // ordering points: a quarter of the table is compared against the heads every cycle,
  // so a head can move at most a few entries between two looks at one line
  always_comb begin
    for (int p = 0; p < SWEEP_PHASES; p++) begin
      for (int k = 0; k < SWEEP_LANES; k++) begin
        phase_point[p][k] = point_r[p*SWEEP_LANES+k];
        phase_ido[p][k]   = ido_r[p*SWEEP_LANES+k];
        phase_class[p][k] = class_r[p*SWEEP_LANES+k];
      end
    end
    sweep_point = phase_point[sweep_r];
    sweep_ido   = phase_ido[sweep_r];
    sweep_class = phase_class[sweep_r];
    for (int k = 0; k < SWEEP_LANES; k++) begin
      lane_hit[k] = point_reached(i_heads, sweep_point[k], sweep_ido[k], sweep_class[k]);
    end
    for (int i = 0; i < RD_LINES; i++) begin
      sweep_hit[i] = (sweep_r == SWEEP_W'(i / SWEEP_LANES)) && lane_hit[i%SWEEP_LANES];
    end
  end

  // pulls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pull_valid <= 1'b0;
    end else if (pull_load) begin
      o_pull_valid <= pact && pact_pull;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pull_load) begin
      o_pull.port   <= PORT_W'(PORT);
      o_pull.rd_idx <= pact_idx;
      o_pull.slice  <= pact_slice;
      o_pull.trk    <= pact_trk;
    end
  end

  // return buffer. the slot index of a line is set at its pull, and before the first reset it can
  // lie beyond the last slot, because the slot count is not a power of two. the buffer is therefore
  // not accessed in reset
  bhm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(BUF_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr && i_rst_n),
      .i_wr_addr(pdata_slot),
      .i_wr_data({pdata_r.poison, pdata_r.data}),
      .i_rd_en  (disp_ram && i_rst_n),
      .i_rd_addr(disp_slot),
      .o_rd_data(ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_push_r <= 1'b0;
    end else begin
      ram_push_r <= disp_ram;
    end
  end

  always_ff @(posedge i_clk) begin
    if (disp_ram) ram_idx_r <= disp_idx;
  end

  // output queue of two lines
  always_comb begin
    push = ram_push_r || disp_now;
    push_line.rd_idx = ram_push_r ? ram_idx_r : disp_idx;
    push_line.burst = burst_r[push_line.rd_idx];
    push_line.last = last_r[push_line.rd_idx];
    push_line.resp = bypass_disp ? pdata_r.resp : resp_r[push_line.rd_idx];
    push_line.poison = ram_push_r ? ram_rd_data[DATA_W+:STRB_W] : bypass_disp ? pdata_r.poison : '0;
    push_line.data = ram_push_r ? ram_rd_data[DATA_W-1:0] : bypass_disp ? pdata_r.data : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (pop) begin
        out_valid_r  <= skid_valid_r || push;
        skid_valid_r <= skid_valid_r && push;
      end else if (push) begin
        out_valid_r  <= 1'b1;
        skid_valid_r <= out_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      if (skid_valid_r) begin
        out_r <= skid_r;
        if (push) skid_r <= push_line;
      end else if (push) begin
        out_r <= push_line;
      end
    end else if (push) begin
      if (out_valid_r) skid_r <= push_line;
      else out_r <= push_line;
    end
  end

  assign o_deliver_valid = out_valid_r;
  assign o_deliver       = out_r;

`ifndef SYNTHESIS
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_alloc_ready)
  else $error("table entry offered during reset");
  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_pull_valid && !o_deliver_valid)
  else $error("transfer offered during reset");
  a_alloc_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_fire |-> i_alloc.rd_idx == alloc_idx_r && !valid_r[i_alloc.rd_idx])
  else $error("read line allocated at a busy index");
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(free_fire && fifo_full))
  else $error("free line list overflow");
  a_line_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) + $countones(
      valid_r
  ) + 32'(alloc_have_r) + RD_LINES - 32'(init_cnt_r) == RD_LINES)
  else $error("read line lost or duplicated");
  a_offer_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_have_r && !alloc_fire |=> alloc_have_r && $stable(
      alloc_idx_r
  ))
  else $error("offered table index withdrawn before it was taken");
  a_place_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_place_valid |-> i_place.port == PORT_W'(PORT) && valid_r[i_place.rd_idx] &&
                      !placed_r[i_place.rd_idx] && !pulled_r[i_place.rd_idx] &&
                      !have_r[i_place.rd_idx] && !zero_r[i_place.rd_idx] &&
                      !ddone_r[i_place.rd_idx])
  else $error("placement report for a line not waiting for one");
  a_pdata_pulled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pdata_v_r |-> pdata_r.port == PORT_W'(PORT) && pulled_r[pdata_r.rd_idx])
  else $error("pulled data for a line not pulled");
  a_pull_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pull_valid && !i_pull_ready |=> o_pull_valid && $stable(
      o_pull
  ))
  else $error("pull dropped or changed while stalled");
  a_deliver_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_deliver_valid && !i_deliver_ready |=> o_deliver_valid && $stable(
      o_deliver
  ))
  else $error("delivery dropped or changed while stalled");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !skid_valid_r || pop)
  else $error("output queue overflow");
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pact && pact_pull |-> !slot_busy_r[slot_pick])
  else $error("pull without a free return slot");
  // line of every busy slot, for the checks
  idx_t slot_line_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (pact && pact_pull) slot_line_r[slot_pick] <= pact_idx;
  end

  a_pdata_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pdata_v_r |-> slot_busy_r[pdata_slot] && slot_line_r[pdata_slot] == pdata_idx)
  else $error("pulled line answered without its return slot");
  a_disp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disp_ram |-> slot_busy_r[disp_slot] && slot_line_r[disp_slot] == disp_idx)
  else $error("line dispatched from the buffer without its return slot");
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(slot_free_r) + $countones(slot_busy_r) == SLOTS)
  else $error("return slot count differs from the busy slots");
  a_deliver_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disp |-> dfront_r[disp_idx] && !ddone_r[disp_idx])
  else $error("line dispatched out of per-ID order");
  a_pull_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pact |-> (pfront_r[pact_idx] && passed_r[pact_idx]) || repull_r[pact_idx])
  else $error("line pulled out of per-ID order or before its ordering point");
`endif

endmodule
