module bhm_port_ar
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int PORT = 0,
    parameter int COUNT_W = 3,
    parameter int RLINE_DEPTH = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input window_t   [NUM_WINDOWS-1:0] i_windows,
    input ord_mode_e                   i_mode,
    input logic                        i_spec_en,
    input logic                        i_poison_fatal,
    input timeout_t                    i_timeout,
    input logic                        i_drain,

    // axi read address
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [    ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [AXI_SIZE_W-1:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic [  AXUSER_W-1:0] i_aruser,

    // write tail as seen by this read
    input logic                     i_aw_hs,
    input logic       [COUNT_W-1:0] i_aw_hs_count,
    input logic       [COUNT_W-1:0] i_alloc_count,
    input seq_t                     i_tail,
    input ord_heads_t               i_heads,

    // oldest read holding an ordering point
    output logic o_rd_wait,
    output seq_t o_rd_point,

    // read return unit
    input  logic                     i_rd_alloc_ready,
    input  logic      [RD_IDX_W-1:0] i_rd_alloc_idx,
    output logic                     o_rd_alloc_valid,
    output rd_alloc_t                o_rd_alloc,

    // lines to the crossbar
    output logic                    o_rline_valid,
    output logic   [   SLICE_W-1:0] o_rline_slice,
    output rline_t                  o_rline,
    input  logic   [NUM_SLICES-1:0] i_rline_credit,

    // burst state for the r beats, and tags coming back from them
    output logic       o_state_valid,
    output burst_tag_t o_state_tag,
    output rstate_t    o_state,
    input  logic       i_tag_free_valid,
    input  burst_tag_t i_tag_free,
    input  logic       i_stash_free_valid,
    input  stash_idx_t i_stash_free,

    // error event
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,

    output logic o_idle
);

  localparam int RLINE_CNT_W = $clog2(RLINE_DEPTH + 1);
  localparam int CREDIT_W = $clog2(XQ_DEPTH + 1);
  localparam int FREE_CNT_W = $clog2(MAX_BURSTS + 1);

  // front
  logic                                         arready_r;
  logic                                         ar_hs;
  ax_req_t                                      in_req;
  logic         [    COUNT_W-1:0]               in_seen;
  logic                                         skid_valid_r;
  ax_req_t                                      skid_req_r;
  logic                                         skid_spec_r;
  logic         [    COUNT_W-1:0]               skid_seen_r;
  logic                                         skid_point_valid_r;
  seq_t                                         skid_point_r;
  logic                                         skid_valid_nxt;
  logic                                         src_valid;
  ax_req_t                                      src_req;
  logic                                         src_spec;
  logic         [    COUNT_W-1:0]               src_seen;
  logic                                         src_point_valid;
  seq_t                                         src_point;
  ax_shape_t                                    src_shape;
  byte_span_t                                   src_span;

  // issue stage, one line per cycle
  logic                                         r1_valid_r;
  ax_req_t                                      r1_req_r;
  logic                                         r1_spec_r;
  logic                                         r1_illegal_r;
  logic                                         r1_revisit_r;
  logic                                         r1_cross_r;
  page_off_t                                    r1_wrap_mask_r;
  byte_span_t                                   r1_span_r;
  win_res_t                                     r1_win;
  logic         [    COUNT_W-1:0]               r1_seen_r;
  logic                                         r1_point_valid_r;
  seq_t                                         r1_point_r;
  logic                                         r1_first_r;
  burst_tag_t                                   r1_tag_r;
  page_line_t                                   r1_line_r;
  line_count_t                                  r1_left_r;
  logic                                         r1_take;
  err_code_e                                    r1_err;
  logic                                         r1_fail;
  logic                                         r1_last;
  logic                                         r1_snoop;
  page_line_t                                   r1_wrap_lines;
  page_line_t                                   r1_line_next;
  burst_tag_t                                   r1_tag;
  logic                                         issue;

  // burst tag free list
  burst_tag_t   [ MAX_BURSTS-1:0]               free_r;
  burst_tag_t                                   free_rd_r;
  burst_tag_t                                   free_wr_r;
  logic         [ FREE_CNT_W-1:0]               free_count_r;
  logic                                         tag_pop;

  // start line stash entries of the r unit
  logic         [STASH_SLOTS-1:0]               stash_busy_r;
  logic                                         stash_have;
  stash_idx_t                                   stash_pick;
  logic                                         stash_take;
  logic                                         stash_ok;

  // read return allocation
  logic                                         rda_valid_r;
  rd_alloc_t                                    rda_r;
  rline_entry_t                                 side_r;
  logic                                         rda_hs;
  logic                                         rda_sent_r;
  rline_entry_t                                 hs_entry;
  logic                                         hs_line;
  rline_entry_t                                 issue_entry;
  logic                                         issue_passed;
  logic                                         fast;

  // line queue and send
  rline_entry_t                                 cand;
  logic                                         cand_valid;
  rline_entry_t                                 queue_head;
  logic                                         queue_full;
  logic                                         queue_empty;
  logic         [RLINE_CNT_W-1:0]               queue_count;
  logic                                         queue_push;
  logic                                         queue_pop;
  logic                                         send;
  logic                                         passed;
  logic         [ NUM_SLICES-1:0][CREDIT_W-1:0] credit_r;
  logic                                         rline_valid_r;
  logic         [    SLICE_W-1:0]               rline_slice_r;
  rline_t                                       rline_r;

  // oldest held ordering point
  logic                                         rd_wait_nxt;
  seq_t                                         rd_point_nxt;
  logic                                         rd_wait_r;
  seq_t                                         rd_point_r;

  logic                                         err_valid_r;
  err_evt_t                                     err_r;

  // request and modes sampled at the handshake
  assign ar_hs   = i_arvalid && o_arready;
  assign in_seen = i_aw_hs_count + COUNT_W'(i_aw_hs);

  always_comb begin
    in_req              = '0;
    in_req.id           = i_arid;
    in_req.addr         = i_araddr;
    in_req.len          = i_arlen;
    in_req.size         = i_arsize;
    in_req.burst        = i_arburst;
    in_req.lock         = i_arlock;
    in_req.user         = axuser_t'(i_aruser);
    in_req.mode         = i_mode;
    in_req.poison_fatal = i_poison_fatal;
    in_req.timeout      = i_timeout;
  end

  // the ordering point is the write tail once every aw accepted up to the ar handshake has
  // been allocated; each held read watches the allocation count until it gets there
  assign src_valid = skid_valid_r || ar_hs;
  assign src_req = skid_valid_r ? skid_req_r : in_req;
  assign src_spec = skid_valid_r ? skid_spec_r : i_spec_en;
  assign src_seen = skid_valid_r ? skid_seen_r : in_seen;
  assign src_point_valid = (skid_valid_r && skid_point_valid_r) || (i_alloc_count == src_seen);
  assign src_point = (skid_valid_r && skid_point_valid_r) ? skid_point_r : i_tail;

  assign src_shape = burst_shape(
      src_req.addr[PAGE_OFFSET_W-1:0], src_req.len, src_req.size, src_req.burst
  );
  assign src_span = burst_span(
      src_req.addr[LINE_OFFSET_W-1:0], src_req.len, src_req.size, src_req.burst
  );
  assign r1_take = !r1_valid_r || (issue && r1_last);
  assign skid_valid_nxt = src_valid && !r1_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      arready_r    <= 1'b1;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      arready_r    <= !skid_valid_nxt && !i_drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_nxt) begin
      skid_req_r         <= src_req;
      skid_spec_r        <= src_spec;
      skid_seen_r        <= src_seen;
      skid_point_valid_r <= src_point_valid;
      skid_point_r       <= src_point;
    end
  end

  // no transfer is accepted in reset, and one can be in the first cycle after it
  assign o_arready = arready_r && i_rst_n;

  // window lookup and shape
  bhm_win u_win (
      .i_clk       (i_clk),
      .i_windows   (i_windows),
      .i_load      (src_valid && r1_take),
      .i_page      (src_req.addr[ADDR_W-1:PAGE_OFFSET_W]),
      .o_hit       (r1_win.hit),
      .o_kind      (r1_win.kind),
      .o_ns_honour (r1_win.ns_honour),
      .o_slice_base(r1_win.slice_base)
  );

  // checks and the line walk
  assign r1_err = burst_check(
      r1_illegal_r, r1_cross_r, r1_win.hit, r1_win.kind, r1_req_r.burst, r1_req_r.lock, 1'b0
  );
  assign r1_fail = r1_err != ERR_NONE;
  assign r1_last = r1_fail || (r1_left_r == line_count_t'(1));
  assign r1_snoop = (r1_win.kind == WIN_COHERENT) && !(r1_win.ns_honour && r1_req_r.user.ns);
  assign r1_wrap_lines = r1_wrap_mask_r[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  assign r1_line_next = (r1_line_r & ~r1_wrap_lines) | ((r1_line_r + 1'b1) & r1_wrap_lines);
  assign r1_tag = r1_first_r ? free_r[free_rd_r] : r1_tag_r;
  assign stash_ok = !r1_revisit_r || r1_fail || stash_have;

  assign issue = r1_valid_r && r1_point_valid_r && (!rda_valid_r || rda_hs) &&
                 (int'(queue_count) + int'(rda_valid_r) < RLINE_DEPTH) &&
                 (!r1_first_r || (free_count_r != '0 && (!r1_fail || !err_valid_r) && stash_ok));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else if (r1_take) begin
      r1_valid_r <= src_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (src_valid && r1_take) begin
      r1_req_r         <= src_req;
      r1_spec_r        <= src_spec;
      r1_illegal_r     <= src_shape.illegal;
      r1_revisit_r     <= src_shape.revisit;
      r1_cross_r       <= src_shape.cross_4k;
      r1_wrap_mask_r   <= src_shape.wrap_mask;
      r1_span_r        <= src_span;
      r1_seen_r        <= src_seen;
      r1_point_valid_r <= src_point_valid;
      r1_point_r       <= src_point;
      r1_first_r       <= 1'b1;
      r1_line_r        <= src_req.addr[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      r1_left_r        <= src_shape.lines;
    end else begin
      if (!r1_point_valid_r && i_alloc_count == r1_seen_r) begin
        r1_point_valid_r <= 1'b1;
        r1_point_r       <= i_tail;
      end
      if (issue) begin
        r1_first_r <= 1'b0;
        r1_line_r  <= r1_line_next;
        r1_left_r  <= r1_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && r1_first_r) begin
      r1_tag_r <= r1_tag;
    end
  end

  // burst tag free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_rd_r    <= '0;
      free_wr_r    <= '0;
      free_count_r <= FREE_CNT_W'(MAX_BURSTS);
      for (int t = 0; t < MAX_BURSTS; t++) begin
        free_r[t] <= BURST_TAG_W'(t);
      end
    end else begin
      if (tag_pop) begin
        free_rd_r <= free_rd_r + 1'b1;
      end
      if (i_tag_free_valid) begin
        free_r[free_wr_r] <= i_tag_free;
        free_wr_r         <= free_wr_r + 1'b1;
      end
      free_count_r <= free_count_r + FREE_CNT_W'(i_tag_free_valid) - FREE_CNT_W'(tag_pop);
    end
  end

  assign tag_pop = issue && r1_first_r;

  // a burst that revisits its start line takes a stash entry at its first line, and the r unit
  // frees it with the last beat. the start line is sent once, and its data serves both visits
  always_comb begin
    stash_pick = '0;
    for (int k = STASH_SLOTS - 1; k >= 0; k--) begin
      if (!stash_busy_r[k]) stash_pick = STASH_W'(k);
    end
  end

  assign stash_have = !(&stash_busy_r);
  assign stash_take = tag_pop && r1_revisit_r && !r1_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_busy_r <= '0;
    end else begin
      if (i_stash_free_valid) begin
        stash_busy_r[i_stash_free] <= 1'b0;
      end
      if (stash_take) begin
        stash_busy_r[stash_pick] <= 1'b1;
      end
    end
  end

  // burst state for the r beats
  assign o_state_valid = tag_pop;
  assign o_state_tag   = r1_tag;

  always_comb begin
    o_state           = '0;
    o_state.id        = r1_req_r.id;
    o_state.failed    = r1_fail;
    o_state.offset    = r1_req_r.addr[PAGE_OFFSET_W-1:0];
    o_state.size      = r1_req_r.size;
    o_state.wrap_mask = r1_wrap_mask_r;
    o_state.beats     = beat_count_t'(r1_req_r.len) + 1'b1;
    o_state.revisit   = r1_revisit_r && !r1_fail;
    o_state.stash     = stash_pick;
  end

  // the line of the issue cycle, sent at once when nothing is queued ahead of it
  always_comb begin
    issue_entry                   = '0;
    issue_entry.slice             = r1_win.slice_base ^ line_fold(r1_line_r);
    issue_entry.ido               = (r1_req_r.mode == ORD_RO_IDO) && r1_req_r.user.ido;
    issue_entry.class_id          = class_of(r1_req_r.user.req_id);
    issue_entry.point             = r1_point_r;
    issue_entry.line.port         = PORT_W'(PORT);
    issue_entry.line.addr         = {r1_req_r.addr[ADDR_W-1:PAGE_OFFSET_W], r1_line_r};
    issue_entry.line.rd_idx       = i_rd_alloc_idx;
    issue_entry.line.point        = r1_point_r;
    issue_entry.line.snoop        = r1_snoop;
    issue_entry.line.spec         = r1_spec_r;
    issue_entry.line.stale        = 1'b0;
    issue_entry.line.poison_fatal = r1_req_r.poison_fatal;
    issue_entry.line.timeout      = r1_req_r.timeout;
    issue_entry.line.bytes.lo     = r1_first_r ? r1_span_r.lo : '0;
    issue_entry.line.bytes.hi     = (r1_left_r == line_count_t'(1)) ? r1_span_r.hi : '1;
  end

  // the index offered by the return unit stays offered until it is taken, so with no table
  // handshake in this cycle it is the one the next cycle's handshake takes
  assign fast = issue && !r1_fail && !rda_valid_r && i_rd_alloc_ready && queue_empty &&
                (credit_r[issue_entry.slice] != '0);

  // read return allocation; the index is the one offered by the return unit in the
  // handshake cycle
  assign rda_hs = rda_valid_r && i_rd_alloc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rda_valid_r <= 1'b0;
    end else if (issue) begin
      rda_valid_r <= 1'b1;
    end else if (rda_hs) begin
      rda_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) rda_sent_r <= fast;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rda_r.rd_idx     <= '0;
      rda_r.id         <= r1_req_r.id;
      rda_r.burst      <= r1_tag;
      rda_r.last       <= r1_last;
      rda_r.point      <= r1_point_r;
      rda_r.ido        <= (r1_req_r.mode == ORD_RO_IDO) && r1_req_r.user.ido;
      rda_r.class_id   <= class_of(r1_req_r.user.req_id);
      rda_r.local_only <= r1_fail;
      rda_r.resp       <= r1_fail ? error_resp(r1_err) : RESP_OKAY;

      side_r           <= issue_entry;
    end
  end

  always_comb begin
    o_rd_alloc        = rda_r;
    o_rd_alloc.rd_idx = i_rd_alloc_idx;
  end

  assign o_rd_alloc_valid = rda_valid_r && i_rst_n;

  // line queue, bypassed when empty
  always_comb begin
    hs_entry             = side_r;
    hs_entry.line.rd_idx = i_rd_alloc_idx;
  end

  assign hs_line    = rda_hs && !rda_r.local_only && !rda_sent_r;
  assign cand       = queue_empty ? hs_entry : queue_head;
  assign cand_valid = queue_empty ? hs_line : 1'b1;
  assign send       = cand_valid && (credit_r[cand.slice] != '0);
  assign queue_push = hs_line && !(queue_empty && send);
  assign queue_pop  = !queue_empty && send;

  bhm_fifo #(
      .WIDTH($bits(rline_entry_t)),
      .DEPTH(RLINE_DEPTH)
  ) u_lines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (hs_entry),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // a read that skips its snoop is stale when its ordering point has not passed at issue
  assign passed = cand.ido ? !seq_before(
      i_heads.class_head[cand.class_id], cand.point
  ) : !seq_before(
      i_heads.head, cand.point
  );
  assign issue_passed = issue_entry.ido ? !seq_before(
      i_heads.class_head[issue_entry.class_id], issue_entry.point
  ) : !seq_before(
      i_heads.head, issue_entry.point
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_r[s] <= CREDIT_W'(XQ_DEPTH);
      end
      rline_valid_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_r[s] <= credit_r[s] + CREDIT_W'(i_rline_credit[s]) -
                       CREDIT_W'(send && cand.slice == SLICE_W'(s)) -
                       CREDIT_W'(fast && issue_entry.slice == SLICE_W'(s));
      end
      rline_valid_r <= send || fast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fast) begin
      rline_slice_r <= issue_entry.slice;
      rline_r       <= issue_entry.line;
      rline_r.stale <= !issue_entry.line.snoop && !issue_passed;
    end else if (send) begin
      rline_slice_r <= cand.slice;
      rline_r       <= cand.line;
      rline_r.stale <= !cand.line.snoop && !passed;
    end
  end

  // oldest held ordering point for the aw room test. points grow in ar order, so it is the
  // first held one of line queue, table allocation, issue stage and skid. a new point is the
  // tail of its cycle, so the register lag lets the tail pass it by two bursts at most.
  always_comb begin
    rd_wait_nxt  = 1'b1;
    rd_point_nxt = '0;
    if (!queue_empty) begin
      rd_point_nxt = queue_head.point;
    end else if (rda_valid_r) begin
      rd_point_nxt = rda_r.point;
    end else if (r1_valid_r && r1_point_valid_r) begin
      rd_point_nxt = r1_point_r;
    end else if (skid_valid_r && skid_point_valid_r) begin
      rd_point_nxt = skid_point_r;
    end else begin
      rd_wait_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= 1'b0;
    end else begin
      rd_wait_r <= rd_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_point_r <= rd_point_nxt;
  end

  // error event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else if (tag_pop && r1_fail) begin
      err_valid_r <= 1'b1;
    end else if (i_err_ready) begin
      err_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_pop && r1_fail) begin
      err_r.code  <= r1_err;
      err_r.fatal <= 1'b0;
      err_r.src   <= ESRC_PORT;
      err_r.unit  <= 2'(PORT);
      err_r.id    <= r1_req_r.id;
      err_r.addr  <= r1_req_r.addr;
    end
  end

  assign o_rline_valid = rline_valid_r && i_rst_n;
  assign o_rline_slice = rline_slice_r;
  assign o_rline = rline_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_rd_wait = rd_wait_r;
  assign o_rd_point = rd_point_r;
  assign o_idle        = !skid_valid_r && !r1_valid_r && !rda_valid_r && queue_empty &&
                         (free_count_r == FREE_CNT_W'(MAX_BURSTS)) && (stash_busy_r == '0);

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r[s]) <= XQ_DEPTH)
    else $error("read credit above the queue depth");
  end
  a_skid_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> !skid_valid_r)
  else $error("ar accepted while the skid buffer is full");
  a_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast |-> !send)
  else $error("two read lines sent in one cycle");
  a_fast_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fast |=> rda_hs && o_rd_alloc.rd_idx == rline_r.rd_idx)
  else $error("read line sent with an index the return unit did not hand out");
  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full)
  else $error("read line pushed into a full queue");
  a_rda_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rda_valid_r && !i_rd_alloc_ready |=> rda_valid_r && $stable(
      rda_r
  ))
  else $error("rd_alloc changed while waiting");
  a_tag_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> free_count_r != '0)
  else $error("burst tag taken from an empty free list");
  a_tag_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tag_free_valid |-> int'(free_count_r) < MAX_BURSTS)
  else $error("burst tag returned to a full free list");
  a_stash_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stash_take |-> !stash_busy_r[stash_pick])
  else $error("stash entry taken while in use");
  a_stash_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stash_free_valid |-> stash_busy_r[i_stash_free])
  else $error("stash entry freed while not in use");
  a_point_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r1_valid_r && !r1_point_valid_r |-> COUNT_W'(r1_seen_r - i_alloc_count) <= COUNT_W'(3))
  else $error("read waits on an allocation count it can never see");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_valid_r && !i_err_ready |=> err_valid_r && $stable(
      err_r
  ))
  else $error("error event changed while waiting");
  a_rd_point_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_wait_r |-> !seq_before(
      i_tail, rd_point_r
  ))
  else $error("held read ordering point fell out of the write window");
`endif

endmodule
