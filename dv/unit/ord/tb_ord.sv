module tb_ord;
  import bhm_pkg::*;

  localparam int PORT = 1;
  localparam int WATCHDOG = 400000;
  localparam int HEAD_LAG = 20;
  localparam int CLASS_LAG = 4;
  localparam int STARVE_LIMIT = 24;
  localparam int HISTORY = 64;
  localparam int SEQ_MOD = 1 << SEQ_W;

  // the hold of a stream line scales with the window (150 cycles at 256 entries), so the younger
  // lines that fit the window keep one commit a cycle through it
  localparam int STREAM_HOLD_CYCLES = ORD_DEPTH * 150 / 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic                        alloc_valid;
  ord_alloc_t                  alloc;
  logic                        bval_valid;
  ord_bval_t                   bval;
  ord_heads_t                  heads;
  logic       [NUM_SLICES-1:0] evt_valid;
  own_evt_t   [NUM_SLICES-1:0] evt;
  logic       [NUM_SLICES-1:0] rel_valid;
  rel_req_t   [NUM_SLICES-1:0] rel;
  logic       [NUM_SLICES-1:0] rel_rsp_valid;
  rel_rsp_t   [NUM_SLICES-1:0] rel_rsp;
  logic                        commit_valid;
  commit_t                     commit;

  bhm_ord #(
      .PORT(PORT)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alloc_valid  (alloc_valid),
      .i_alloc        (alloc),
      .i_bval_valid   (bval_valid),
      .i_bval         (bval),
      .o_heads        (heads),
      .i_evt_valid    (evt_valid),
      .i_evt          (evt),
      .i_rel_valid    (rel_valid),
      .i_rel          (rel),
      .o_rel_rsp_valid(rel_rsp_valid),
      .o_rel_rsp      (rel_rsp),
      .o_commit_valid (commit_valid),
      .o_commit       (commit)
  );

  // knobs
  int lines_total;
  int mode_sel;
  int max_burst;
  int own_delay;
  int stall_pct;
  int fail_pct;
  int abort_pct;
  int nosnoop_pct;
  int rel_pct;
  int ro_pct;
  int ido_pct;
  int bval_delay;
  bit stream;
  int reset_at;
  int stream_hold;
  bit force_alloc;

  // directed bursts of four lines, one at a time, whose leading lines fail before the burst is
  // validated
  bit fail_head;
  int fail_at;
  int bval_at;
  int fail_bursts;
  int fail_pattern;
  int passed_expected;
  int passed_seen;

  // reference model: one record per window slot, with unbounded sequence numbers
  typedef enum int {
    RULE_ALL,
    RULE_NONE,
    RULE_CLASS
  } rule_e;

  int    m_abs         [  ORD_DEPTH];
  rule_e m_rule        [  ORD_DEPTH];
  int    m_class       [  ORD_DEPTH];
  bit    m_snoop       [  ORD_DEPTH];
  bit    m_valid       [  ORD_DEPTH];
  bit    m_abort       [  ORD_DEPTH];
  bit    m_owned       [  ORD_DEPTH];
  bit    m_sent        [  ORD_DEPTH];
  bit    m_counted     [  ORD_DEPTH];
  bit    m_failed      [  ORD_DEPTH];
  int    m_slice       [  ORD_DEPTH];
  int    m_since       [  ORD_DEPTH];
  int    abs_tail;
  int    abs_head;
  int    class_head_abs[NUM_CLASSES];
  int    head_hist     [    HISTORY];
  int    class_hist    [    HISTORY] [NUM_CLASSES];

  // slice side, per slot
  typedef enum int {
    S_FREE,
    S_ACQUIRE,
    S_OWNED,
    S_DONE_WAIT,
    S_FINISHED
  } side_e;

  side_e s_state            [      ORD_DEPTH];
  int    s_evt_at           [      ORD_DEPTH];
  bit    s_fail             [      ORD_DEPTH];
  int    s_done_at          [      ORD_DEPTH];
  bit    s_rel_out          [      ORD_DEPTH];
  bit    granted_now        [      ORD_DEPTH];
  int    trk_of             [      ORD_DEPTH];
  int    slot_of_trk        [   1 << TRK_W];

  // bursts waiting for their validation
  int    burst_base         [              $];
  int    burst_lines        [              $];
  int    burst_at           [              $];
  bit    burst_ok           [              $];

  // inputs driven in the last cycle, applied to the model once the dut has taken them
  bit    last_alloc;
  int    last_alloc_lines;
  rule_e last_alloc_rule;
  int    last_alloc_class;
  bit    last_alloc_snoop;
  int    last_alloc_slice   [BURST_LINES_MAX];
  bit    last_bval;
  int    last_bval_base;
  int    last_bval_lines;
  bit    last_bval_ok;
  int    last_evt_slot      [     NUM_SLICES];
  int    last_rel_slot      [     NUM_SLICES];

  // statistics and checks
  int    cycle;
  int    commits;
  int    aborts;
  int    fails;
  int    grants;
  int    same_cycle;
  int    same_cycle_refused;
  int    refusals;
  int    expect_slot;
  int    starve_run;
  int    last_progress;
  int    window_start;
  int    window_commits;
  int    lines_issued;

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  function automatic int pick(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic int slot(int a);
    return a % ORD_DEPTH;
  endfunction

  function automatic seq_t seq_of(int a);
    return seq_t'(a % SEQ_MOD);
  endfunction

  // absolute value of a dut sequence number, taken as the one closest to a reference
  function automatic int abs_of(seq_t value, int ref_abs);
    int diff;
    diff = (int'(value) - (ref_abs % SEQ_MOD) + SEQ_MOD) % SEQ_MOD;
    if (diff > SEQ_MOD / 2) diff -= SEQ_MOD;
    return ref_abs + diff;
  endfunction

  // oldest uncounted write overall and per class, from the ordering rules
  function automatic void model_heads();
    abs_head = abs_tail;
    for (int c = 0; c < NUM_CLASSES; c++) class_head_abs[c] = abs_tail;
    for (int a = abs_tail - ORD_DEPTH; a < abs_tail; a++) begin
      if (a < 0) continue;
      if (m_abs[slot(a)] != a || m_counted[slot(a)]) continue;
      if (abs_head == abs_tail) abs_head = a;
      if (class_head_abs[m_class[slot(a)]] == abs_tail) class_head_abs[m_class[slot(a)]] = a;
    end
  endfunction

  function automatic bit order_met(int s);
    case (m_rule[s])
      RULE_NONE:  return 1'b1;
      RULE_CLASS: return class_head_abs[m_class[s]] == m_abs[s];
      default:    return abs_head == m_abs[s];
    endcase
  endfunction

  function automatic bit committable(int s);
    if (m_abs[s] < 0 || !m_owned[s] || m_sent[s]) return 1'b0;
    if (m_abort[s]) return 1'b1;
    return m_valid[s] && order_met(s);
  endfunction

  // an owned report driven in the last cycle takes part in that cycle's decisions
  function automatic bit owned_then(int s);
    if (m_owned[s]) return 1'b1;
    for (int l = 0; l < NUM_SLICES; l++) begin
      if (last_evt_slot[l] == s && evt_valid[l] && evt[l].kind == OEVT_OWNED) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the commit decided in the last cycle, against the state of that cycle
  function automatic int check_commit();
    int s;
    if (!commit_valid) return -1;
    s = slot_of_trk[commit.trk];
    if (s < 0 || m_abs[s] < 0) fail("commit for an unknown tracker");
    if (int'(commit.slice) != m_slice[s]) fail("commit sent to the wrong slice");
    if (!owned_then(s)) fail($sformatf("commit of seq %0d that is not owned", m_abs[s]));
    if (m_sent[s]) fail($sformatf("second commit or abort for seq %0d", m_abs[s]));
    if (commit.kind == CMT_ABORT) begin
      if (!m_abort[s]) fail($sformatf("abort of seq %0d that was validated", m_abs[s]));
    end else begin
      if (m_abort[s]) fail($sformatf("commit of aborted seq %0d", m_abs[s]));
      if (!m_valid[s])
        fail($sformatf("commit of seq %0d before its burst was validated", m_abs[s]));
      if (!order_met(s))
        fail($sformatf(
             "seq %0d committed before a write its mode orders first (head %0d)", m_abs[s], abs_head
             ));
    end
    if (expect_slot >= 0 && expect_slot != s) fail("owned commit head was not committed at once");
    return s;
  endfunction

  function automatic void check_releases(int committed_slot);
    for (int s = 0; s < ORD_DEPTH; s++) granted_now[s] = 1'b0;
    for (int l = 0; l < NUM_SLICES; l++) begin
      int s;
      bit expected;
      s = last_rel_slot[l];
      if ((s >= 0) != rel_rsp_valid[l]) fail("release answer missing or unexpected");
      if (s < 0) continue;
      if (int'(rel_rsp[l].trk) != trk_of[s]) fail("release answer for the wrong tracker");
      expected = owned_then(s) && !m_sent[s] && s != committed_slot;
      if (!m_owned[s] && owned_then(s)) begin
        same_cycle++;
        if (!rel_rsp[l].granted) same_cycle_refused++;
      end
      if (rel_rsp[l].granted != expected) begin
        fail($sformatf(
             "release of seq %0d %s, expected %s",
             m_abs[s],
             rel_rsp[l].granted ? "granted" : "refused",
             expected ? "grant" : "refusal"
             ));
      end
      s_rel_out[s] = 1'b0;
      if (rel_rsp[l].granted) begin
        grants++;
        granted_now[s] = 1'b1;
        m_owned[s] = 1'b0;
        s_state[s] = S_ACQUIRE;
        s_evt_at[s] = cycle + 1 + pick(own_delay + 1);
        s_fail[s] = chance(fail_pct);
      end else begin
        refusals++;
        if (!(m_sent[s] || s == committed_slot)) fail("release refused without a commit or abort");
      end
    end
  endfunction

  function automatic void apply_commit(int s);
    if (s < 0) return;
    m_sent[s] = 1'b1;
    last_progress = cycle;
    if (commit.kind == CMT_ABORT) begin
      aborts++;
      m_counted[s] = 1'b1;
      s_state[s]   = S_FINISHED;
    end else begin
      commits++;
      if (cycle >= window_start) window_commits++;
      if (m_snoop[s]) begin
        m_counted[s] = 1'b1;
        s_state[s]   = S_FINISHED;
      end else begin
        s_state[s]   = S_DONE_WAIT;
        s_done_at[s] = cycle + 1 + pick(8);
      end
    end
  endfunction

  function automatic void apply_inputs();
    if (last_alloc) begin
      for (int j = 0; j < last_alloc_lines; j++) begin
        int s;
        s            = slot(abs_tail + j);
        m_abs[s]     = abs_tail + j;
        m_rule[s]    = last_alloc_rule;
        m_class[s]   = last_alloc_class;
        m_snoop[s]   = last_alloc_snoop;
        m_valid[s]   = 1'b0;
        m_abort[s]   = 1'b0;
        m_owned[s]   = 1'b0;
        m_sent[s]    = 1'b0;
        m_counted[s] = 1'b0;
        m_failed[s]  = 1'b0;
        m_slice[s]   = last_alloc_slice[j];
        m_since[s]   = -1;
        s_state[s]   = S_ACQUIRE;
        s_rel_out[s] = 1'b0;
        if (fail_head) begin
          s_evt_at[s] = cycle + 1 + pick(4);
        end else if (stream) begin
          s_evt_at[s] = cycle + 2 + j;
          if (stream_hold > 0 && (abs_tail + j) % stream_hold == 0)
            s_evt_at[s] += STREAM_HOLD_CYCLES;
        end else if (!last_alloc_snoop) begin
          s_evt_at[s] = cycle + 1 + pick(3);
        end else if (chance(stall_pct)) begin
          s_evt_at[s] = cycle + 150 + pick(100);
        end else begin
          s_evt_at[s] = cycle + 1 + pick(own_delay + 1);
        end
        s_fail[s] = last_alloc_snoop && chance(fail_pct);

        // patterns 0 to 2 fail lines 0 to k, which the head passes before the validation, and 3
        // to 5 fail line 1, 2 or 3 alone behind an owned line 0
        if (fail_head) begin
          s_fail[s] = (fail_pattern < 3) ? j <= fail_pattern : j == fail_pattern - 2;
          if (s_fail[s]) s_evt_at[s] = cycle + fail_at + j;
        end
      end
      abs_tail += last_alloc_lines;
    end
    if (last_bval) begin
      for (int j = 0; j < last_bval_lines; j++) begin
        int s;
        s = slot(last_bval_base + j);
        if (m_abs[s] != last_bval_base + j) continue;
        if (last_bval_ok) m_valid[s] = 1'b1;
        else m_abort[s] = 1'b1;
      end
    end
    for (int l = 0; l < NUM_SLICES; l++) begin
      int s;
      s = last_evt_slot[l];
      if (s < 0) continue;
      case (evt[l].kind)
        OEVT_OWNED: m_owned[s] = !granted_now[s];
        OEVT_FAILED: begin
          m_failed[s]  = 1'b1;
          m_counted[s] = 1'b1;
        end
        default: m_counted[s] = 1'b1;
      endcase
    end
  endfunction

  // dut heads against the model: never ahead of it, and behind it only for a bounded time
  function automatic void check_heads();
    int dut_head;
    int old_head;
    dut_head = abs_of(heads.head, abs_head);
    if (dut_head > abs_head)
      fail($sformatf("head %0d ahead of the oldest uncounted write %0d", dut_head, abs_head));
    old_head = (cycle > HISTORY) ? head_hist[(cycle-HEAD_LAG)%HISTORY] : 0;
    if (dut_head < old_head)
      fail($sformatf("head %0d stale for too long (%0d)", dut_head, old_head));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int dut_class;
      int old_class;
      dut_class = abs_of(heads.class_head[c], abs_head);
      if (dut_class > class_head_abs[c]) begin
        fail($sformatf(
             "class %0d head %0d ahead of its oldest uncounted write %0d",
             c,
             dut_class,
             class_head_abs[c]
             ));
      end
      old_class = (cycle > HISTORY) ? class_hist[(cycle-CLASS_LAG)%HISTORY][c] : 0;
      if (dut_class < old_class) fail($sformatf("class %0d head stale for too long", c));
    end
    head_hist[cycle%HISTORY] = abs_head;
    for (int c = 0; c < NUM_CLASSES; c++) class_hist[cycle%HISTORY][c] = class_head_abs[c];
  endfunction

  // a committable write must not wait while the unit sends nothing
  function automatic void check_progress(bit committed);
    bit waiting;
    waiting = 1'b0;
    for (int s = 0; s < ORD_DEPTH; s++) begin
      if (committable(s)) begin
        if (m_since[s] < 0) m_since[s] = cycle;
        if (cycle - m_since[s] >= 8) waiting = 1'b1;
      end else begin
        m_since[s] = -1;
      end
    end
    starve_run = (waiting && !committed) ? starve_run + 1 : 0;
    if (starve_run > STARVE_LIMIT) fail("committable writes left waiting while no commit was sent");
  endfunction

  // the owned head must commit in the next cycle once the dut head points at it
  function automatic void arm_head_check();
    int s;
    expect_slot = -1;
    if (abs_head == abs_tail) return;
    s = slot(abs_head);
    if (abs_of(heads.head, abs_head) == abs_head && committable(s)) expect_slot = s;
  endfunction

  // free slots the port could reuse
  function automatic void retire();
    int dut_head;
    dut_head = abs_of(heads.head, abs_head);
    for (int s = 0; s < ORD_DEPTH; s++) begin
      if (m_abs[s] >= 0 && m_abs[s] < dut_head && m_counted[s] && s_state[s] == S_FINISHED) begin
        m_abs[s]   = -1;
        s_state[s] = S_FREE;
      end
    end
  endfunction

  function automatic rule_e draw_rule(output ord_mode_e mode, output logic ro, output logic ido);
    int choice;
    choice = (mode_sel == 3) ? pick(3) : mode_sel;
    mode = ord_mode_e'(choice);
    ro = chance(ro_pct);
    ido = chance(ido_pct);
    if (mode != ORD_STRICT && ro) return RULE_NONE;
    if (mode == ORD_RO_IDO && ido) return RULE_CLASS;
    return RULE_ALL;
  endfunction

  task automatic drive();
    int        dut_head;
    ord_mode_e mode;
    logic      ro;
    logic      ido;
    alloc_valid <= 1'b0;
    bval_valid  <= 1'b0;
    evt_valid   <= '0;
    rel_valid   <= '0;
    last_alloc = 1'b0;
    last_bval  = 1'b0;
    for (int l = 0; l < NUM_SLICES; l++) begin
      last_evt_slot[l] = -1;
      last_rel_slot[l] = -1;
    end

    // new burst
    dut_head = abs_of(heads.head, abs_head);
    if (lines_issued < lines_total && (stream || force_alloc || chance(60)) &&
        !(fail_head && burst_base.size() != 0)) begin
      int lines;
      bit space;
      lines = (stream || fail_head) ? 4 : 1 + pick(max_burst);
      if (lines > lines_total - lines_issued) lines = lines_total - lines_issued;

      // the port keeps the tail within the window of its oldest burst not yet validated
      space = (abs_tail + lines - dut_head) <= ORD_DEPTH;
      if (burst_base.size() != 0 && abs_tail + lines - burst_base[0] > ORD_DEPTH) space = 1'b0;
      for (int j = 0; j < lines && space; j++) if (m_abs[slot(abs_tail+j)] >= 0) space = 1'b0;
      if (space) begin
        last_alloc       = 1'b1;
        last_alloc_lines = lines;
        last_alloc_rule  = draw_rule(mode, ro, ido);
        last_alloc_class = pick(NUM_CLASSES);
        last_alloc_snoop = stream || fail_head || !chance(nosnoop_pct);
        for (int j = 0; j < lines; j++)
        last_alloc_slice[j] = stream ? (abs_tail + j) % NUM_SLICES : pick(NUM_SLICES);
        alloc_valid    <= 1'b1;
        alloc.base     <= seq_of(abs_tail);
        alloc.lines    <= BURST_LINES_W'(lines);
        alloc.mode     <= mode;
        alloc.ro       <= ro;
        alloc.ido      <= ido;
        alloc.class_id <= CLASS_W'(last_alloc_class);
        alloc.snoop    <= last_alloc_snoop;
        burst_base.push_back(abs_tail);
        burst_lines.push_back(lines);
        if (fail_head) begin
          fail_pattern = fail_bursts % 6;
          burst_at.push_back(cycle + 1 + bval_at);
          burst_ok.push_back((fail_bursts / 6) % 2 == 0);
          if (fail_pattern < 3) passed_expected++;
          fail_bursts++;
        end else begin
          burst_at.push_back(cycle + 1 + (stream ? 0 : pick(bval_delay + 1)));
          burst_ok.push_back(!chance(abort_pct));
        end
        lines_issued += lines;
      end
    end

    // burst validation, in burst order
    if (burst_base.size() > 0 && burst_at[0] <= cycle) begin
      last_bval       = 1'b1;
      last_bval_base  = burst_base.pop_front();
      last_bval_lines = burst_lines.pop_front();
      last_bval_ok    = burst_ok.pop_front();
      void'(burst_at.pop_front());
      if (dut_head > last_bval_base) passed_seen++;
      bval_valid <= 1'b1;
      bval.base  <= seq_of(last_bval_base);
      bval.lines <= BURST_LINES_W'(last_bval_lines);
      bval.ok    <= last_bval_ok;
    end

    // slice events, one per lane
    for (int l = 0; l < NUM_SLICES; l++) begin
      int chosen;
      chosen = -1;
      for (int s = 0; s < ORD_DEPTH && chosen < 0; s++) begin
        if (m_abs[s] < 0 || m_slice[s] != l) continue;
        if (s_state[s] == S_ACQUIRE && s_evt_at[s] <= cycle) chosen = s;
        if (s_state[s] == S_DONE_WAIT && s_done_at[s] <= cycle) chosen = s;
      end
      if (chosen < 0) continue;
      last_evt_slot[l] = chosen;
      evt_valid[l] <= 1'b1;
      evt[l].port  <= PORT_W'(PORT);
      evt[l].seq   <= seq_of(m_abs[chosen]);
      evt[l].slice <= SLICE_W'(l);
      evt[l].trk   <= trk_idx_t'(trk_of[chosen]);
      if (s_state[chosen] == S_DONE_WAIT) begin
        evt[l].kind <= OEVT_DONE;
        s_state[chosen] = S_FINISHED;
      end else if (s_fail[chosen]) begin
        evt[l].kind <= OEVT_FAILED;
        s_state[chosen] = S_FINISHED;
        fails++;
      end else begin
        evt[l].kind <= OEVT_OWNED;
        s_state[chosen] = S_OWNED;
      end
    end

    // release requests from inbound snoops and yields
    for (int l = 0; l < NUM_SLICES; l++) begin
      int count;
      int chosen;
      if (!chance(rel_pct)) continue;
      count  = 0;
      chosen = -1;
      for (int s = 0; s < ORD_DEPTH; s++) begin
        if (m_abs[s] >= 0 && m_slice[s] == l && s_state[s] == S_OWNED && !s_rel_out[s] &&
            (m_owned[s] || last_evt_slot[l] == s)) begin
          count++;
          if (pick(count) == 0) chosen = s;
        end
      end
      if (chosen < 0) continue;
      last_rel_slot[l]  = chosen;
      s_rel_out[chosen] = 1'b1;
      rel_valid[l] <= 1'b1;
      rel[l].port  <= PORT_W'(PORT);
      rel[l].seq   <= seq_of(m_abs[chosen]);
      rel[l].slice <= SLICE_W'(l);
      rel[l].trk   <= trk_idx_t'(trk_of[chosen]);
    end
  endtask

  // a reset abandons every write: the model starts again from an empty window
  function automatic void clear_model();
    for (int s = 0; s < ORD_DEPTH; s++) begin
      m_abs[s]     = -1;
      s_state[s]   = S_FREE;
      s_rel_out[s] = 1'b0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      head_hist[h] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) class_hist[h][c] = 0;
    end
    abs_tail = 0;
    abs_head = 0;
    for (int c = 0; c < NUM_CLASSES; c++) class_head_abs[c] = 0;
    expect_slot = -1;
    starve_run  = 0;
    burst_base.delete();
    burst_lines.delete();
    burst_at.delete();
    burst_ok.delete();
    for (int l = 0; l < NUM_SLICES; l++) begin
      last_evt_slot[l] = -1;
      last_rel_slot[l] = -1;
    end
    last_alloc = 1'b0;
    last_bval  = 1'b0;
  endfunction

  function automatic bit drained();
    if (lines_issued < lines_total || burst_base.size() != 0) return 1'b0;
    for (int s = 0; s < ORD_DEPTH; s++) if (m_abs[s] >= 0) return 1'b0;
    return abs_of(heads.head, abs_head) == abs_tail;
  endfunction

  initial begin
    int committed_slot;
    if (!$value$plusargs("lines=%d", lines_total)) lines_total = 20000;
    if (!$value$plusargs("mode=%d", mode_sel)) mode_sel = 0;
    if (!$value$plusargs("max_burst=%d", max_burst)) max_burst = 8;
    if (!$value$plusargs("own_delay=%d", own_delay)) own_delay = 40;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("fail_pct=%d", fail_pct)) fail_pct = 0;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("nosnoop_pct=%d", nosnoop_pct)) nosnoop_pct = 0;
    if (!$value$plusargs("rel_pct=%d", rel_pct)) rel_pct = 0;
    if (!$value$plusargs("ro_pct=%d", ro_pct)) ro_pct = 50;
    if (!$value$plusargs("ido_pct=%d", ido_pct)) ido_pct = 50;
    if (!$value$plusargs("bval_delay=%d", bval_delay)) bval_delay = 20;
    stream = $test$plusargs("stream");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("stream_hold=%d", stream_hold)) stream_hold = 0;
    fail_head = $test$plusargs("fail_head");
    if (!$value$plusargs("fail_at=%d", fail_at)) fail_at = 4;
    if (!$value$plusargs("bval_at=%d", bval_at)) bval_at = 60;
    fail_bursts     = 0;
    fail_pattern    = 0;
    passed_expected = 0;
    passed_seen     = 0;

    for (int s = 0; s < ORD_DEPTH; s++) begin
      m_abs[s]   = -1;
      s_state[s] = S_FREE;
      trk_of[s]  = s;
    end
    for (int s = ORD_DEPTH - 1; s > 0; s--) begin
      int j;
      int t;
      j = pick(s + 1);
      t = trk_of[s];
      trk_of[s] = trk_of[j];
      trk_of[j] = t;
    end
    for (int t = 0; t < (1 << TRK_W); t++) slot_of_trk[t] = -1;
    for (int s = 0; s < ORD_DEPTH; s++) slot_of_trk[trk_of[s]] = s;
    for (int h = 0; h < HISTORY; h++) begin
      head_hist[h] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) class_hist[h][c] = 0;
    end
    abs_tail = 0;
    abs_head = 0;
    for (int c = 0; c < NUM_CLASSES; c++) class_head_abs[c] = 0;
    expect_slot  = -1;
    window_start = stream ? 2000 : WATCHDOG;
    alloc_valid  = 1'b0;
    bval_valid   = 1'b0;
    evt_valid    = '0;
    rel_valid    = '0;
    alloc        = '0;
    bval         = '0;
    evt          = '0;
    rel          = '0;
    for (int l = 0; l < NUM_SLICES; l++) begin
      last_evt_slot[l] = -1;
      last_rel_slot[l] = -1;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    forever begin
      @(negedge clk);
      cycle++;
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        alloc_valid <= 1'b0;
        bval_valid  <= 1'b0;
        evt_valid   <= '0;
        rel_valid   <= '0;
        clear_model();
        repeat (3) begin
          @(negedge clk);
          cycle++;
          if (commit_valid || rel_rsp_valid != '0) fail("message sent during reset");
        end
        rst_n = 1'b1;
        if (heads.head != '0 || commit_valid) fail("state left over from before the reset");
        force_alloc   = 1'b1;
        last_progress = cycle;
        drive();
        force_alloc = 1'b0;
        if (!last_alloc) fail("no allocation in the first cycle after reset");
        continue;
      end
      committed_slot = check_commit();
      check_releases(committed_slot);
      apply_commit(committed_slot);
      apply_inputs();
      model_heads();
      check_heads();
      check_progress(committed_slot >= 0);
      retire();
      arm_head_check();
      if (stream && cycle == window_start + 4000) begin
        if (window_commits < 3900)
          fail($sformatf("%0d commits in 4000 cycles of streaming", window_commits));
        $display("streaming: %0d commits in 4000 cycles", window_commits);
      end
      if (drained()) break;
      if (cycle - last_progress > 5000 || cycle > WATCHDOG) fail("watchdog: no progress");
      drive();
    end

    if (commits + aborts + fails < 1) fail("nothing committed");
    if (fail_head) begin
      $display("bursts %0d, passed at the head before their validation %0d of %0d expected",
               fail_bursts, passed_seen, passed_expected);
      if (passed_seen != passed_expected) fail("bursts passed before validation not as planned");
    end
    $display(
        "lines %0d commits %0d aborts %0d failed %0d releases granted %0d refused %0d cycles %0d",
        lines_total, commits, aborts, fails, grants, refusals, cycle);
    $display("releases in the cycle of their owned report %0d, refused for a commit %0d",
             same_cycle, same_cycle_refused);
    $display("TEST PASSED");
    $finish;
  end

endmodule
