module tb_dat;
  import bhm_pkg::*;

  localparam int PORT = 2;
  localparam int WATCHDOG = 400000;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int MAX_CYCLES = 1 << 19;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  ord_heads_t                 heads;
  logic                       alloc_ready;
  logic        [RD_IDX_W-1:0] alloc_idx;
  logic                       alloc_valid;
  rd_alloc_t                  alloc;
  logic                       place_valid;
  place_t                     place;
  logic                       pull_valid;
  logic                       pull_ready;
  pull_t                      pull;
  logic                       pdata_valid;
  pdata_t                     pdata;
  logic                       deliver_valid;
  logic                       deliver_ready;
  rd_deliver_t                deliver;

  bhm_dat #(
      .PORT(PORT)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_heads        (heads),
      .o_alloc_ready  (alloc_ready),
      .o_alloc_idx    (alloc_idx),
      .i_alloc_valid  (alloc_valid),
      .i_alloc        (alloc),
      .i_place_valid  (place_valid),
      .i_place        (place),
      .o_pull_valid   (pull_valid),
      .i_pull_ready   (pull_ready),
      .o_pull         (pull),
      .i_pdata_valid  (pdata_valid),
      .i_pdata        (pdata),
      .o_deliver_valid(deliver_valid),
      .i_deliver_ready(deliver_ready),
      .o_deliver      (deliver)
  );

  // knobs
  int lines_total;
  int num_ids;
  int max_burst;
  int fetch_delay;
  int pdata_min;
  int pdata_max;
  int fail_pct;
  int local_pct;
  int refetch_pct;
  int ido_pct;
  int pull_ready_pct;
  int deliver_ready_pct;
  int write_pct;
  bit idle;
  bit stream;
  int reset_at;
  bit force_alloc;
  bit fast_heads;
  int active_len;
  int quiet_len;
  int commit_pct;
  int class_pct;

  // write side seen by the reads: tail, head and class heads as unbounded sequence numbers
  int w_tail;
  int w_head;
  int w_class[NUM_CLASSES];
  int w_pend[NUM_CLASSES];
  int hist_head[MAX_CYCLES];
  int hist_class[MAX_CYCLES][NUM_CLASSES];

  // reference model of every line, by table index
  // a line is placed shortly after allocation and may be pulled from then on; the slice answers
  // a pull once the line's data is there
  typedef enum int {
    L_FREE,
    L_FETCH,
    L_PLACED,
    L_PULLED,
    L_DATA,
    L_FAILED,
    L_LOCAL
  } line_e;

  line_e      l_state         [  RD_LINES];
  int         l_id            [  RD_LINES];
  int         l_burst         [  RD_LINES];
  bit         l_last          [  RD_LINES];
  int         l_point         [  RD_LINES];
  bit         l_ido           [  RD_LINES];
  int         l_class         [  RD_LINES];
  axi_resp_e  l_resp          [  RD_LINES];
  bit         l_pulled        [  RD_LINES];
  int         l_place_at      [  RD_LINES];
  int         l_ready_at      [  RD_LINES];
  bit         l_fetched       [  RD_LINES];
  int         l_pdata_at      [  RD_LINES];
  bit         l_refetch       [  RD_LINES];
  int         l_slice         [  RD_LINES];
  int         l_trk           [  RD_LINES];
  line_data_t l_data          [  RD_LINES];
  line_mask_t l_poison        [  RD_LINES];
  int         l_order         [  RD_LINES];
  int         l_alloc_at      [  RD_LINES];
  int         id_queue        [int]        [$];

  // read bursts waiting for table entries
  int         ar_id;
  int         ar_lines;
  int         ar_done;
  int         ar_burst;
  int         ar_point;
  bit         ar_ido;
  int         ar_class;
  bit         ar_local;
  axi_resp_e  ar_resp;
  bit         ar_busy;
  int         burst_next;
  bit         burst_used      [MAX_BURSTS];

  // bookkeeping
  int         cycle;
  int         issued;
  int         delivered;
  int         pulls;
  int         refetches;
  int         failed_lines;
  int         local_lines;
  int         order_count;
  int         last_progress;
  int         pull_seen_at;
  int         deliver_seen_at;
  int         place_sent_at   [  RD_LINES];
  int         pdata_sent_at   [  RD_LINES];
  bit         last_alloc;
  int         last_alloc_idx;
  int         window_start;
  int         window_count;
  int         bypass_checks;

  // outstanding lines and their table state, printed on a failure
  function automatic void dump_lines();
    for (int i = 0; i < RD_LINES; i++) begin
      if (l_state[i] == L_FREE) continue;
      $display("line %0d model %0d id %0d point %0d ido %0d | table %b", i, l_state[i], l_id[i],
               l_point[i], l_ido[i], {dut.valid_r[i], dut.pfront_r[i], dut.pdone_r[i],
                                      dut.dfront_r[i], dut.ddone_r[i], dut.placed_r[i], dut.zero_r[i],
                                      dut.pulled_r[i], dut.have_r[i], dut.repull_r[i],
                                      dut.passed_r[i], dut.has_next_r[i]});
    end
  endfunction

  function automatic void fail(string why);
    dump_lines();
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    $fatal(1, why);
  endfunction

  function automatic int pick(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic seq_t seq_of(int a);
    return seq_t'(a % SEQ_MOD);
  endfunction

  // the ordering point of a line has passed under the heads driven in a given cycle
  function automatic bit reached(int s, int at);
    int h;
    if (at < 0) return 1'b0;
    h = l_ido[s] ? hist_class[at][l_class[s]] : hist_head[at];
    return h >= l_point[s];
  endfunction

  // write side: the tail moves with new writes, the heads follow without passing it
  task automatic drive_heads();
    if (chance(write_pct) && w_tail - w_head < ORD_DEPTH - 4) w_tail += 1 + pick(3);
    if (!stream && chance(50)) begin
      int step;
      step   = pick(4);
      w_head = (w_head + step > w_tail) ? w_tail : w_head + step;
    end
    if (stream) w_head = w_tail;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (w_class[c] < w_head) w_class[c] = w_head;
      if (chance(30)) w_class[c] = (w_class[c] + pick(6) > w_tail) ? w_tail : w_class[c] + pick(6);
    end
    heads.head <= seq_of(w_head);
    for (int c = 0; c < NUM_CLASSES; c++) heads.class_head[c] <= seq_of(w_class[c]);
    hist_head[cycle] = w_head;
    for (int c = 0; c < NUM_CLASSES; c++) hist_class[cycle][c] = w_class[c];
  endtask

  // write side at the ordering unit's rates: the head passes up to 17 entries a cycle, a burst of
  // up to 64 lines joins the tail, and a class head is its oldest uncommitted write or the tail.
  // the tail stays within the window of the head and of the held read point, as at the port.
  // writes stop in quiet periods, so the heads stand still and every read must drain
  function automatic bit quiet_now();
    return (cycle % (active_len + quiet_len)) >= active_len;
  endfunction

  task automatic drive_fast_heads();
    int limit;
    int lines;
    int room;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (w_pend[c] >= 0 && (quiet_now() || chance(commit_pct))) w_pend[c] = -1;
    end
    limit = w_tail;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (w_pend[c] >= 0 && w_pend[c] < limit) limit = w_pend[c];
    end
    w_head = (w_head + 17 > limit) ? limit : w_head + 17;
    if (!quiet_now() && chance(write_pct)) begin
      lines = 1 + pick(BURST_LINES_MAX);
      room  = w_head + ORD_DEPTH - w_tail;
      if (ar_busy && ar_point + ORD_DEPTH - 1 - w_tail < room)
        room = ar_point + ORD_DEPTH - 1 - w_tail;
      if (lines > room) lines = room;
      if (lines > 0) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (w_pend[c] < 0 && chance(class_pct)) w_pend[c] = w_tail + pick(lines);
        end
        w_tail += lines;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) w_class[c] = (w_pend[c] >= 0) ? w_pend[c] : w_tail;
    heads.head <= seq_of(w_head);
    for (int c = 0; c < NUM_CLASSES; c++) heads.class_head[c] <= seq_of(w_class[c]);
    hist_head[cycle] = w_head;
    for (int c = 0; c < NUM_CLASSES; c++) hist_class[cycle][c] = w_class[c];
  endtask

  // at the end of a quiet period every line allocated before it began has been delivered
  function automatic void check_quiet();
    int period_start;
    if ((cycle % (active_len + quiet_len)) != active_len + quiet_len - 1) return;
    period_start = cycle - quiet_len + 1;
    for (int s = 0; s < RD_LINES; s++) begin
      if (l_state[s] != L_FREE && l_alloc_at[s] < period_start) begin
        fail($sformatf("line %0d (point %0d, ido %0d, class %0d) still held after %0d quiet cycles",
                       s, l_point[s], l_ido[s], l_class[s], quiet_len));
      end
    end
  endfunction

  // table allocation, one line per cycle
  task automatic drive_alloc();
    alloc_valid <= 1'b0;
    last_alloc = 1'b0;
    if (!ar_busy && issued < lines_total && (!idle || delivered == issued)) begin
      int free_tag;
      free_tag = -1;
      for (int b = 0; b < MAX_BURSTS && free_tag < 0; b++) begin
        if (!burst_used[(burst_next+b)%MAX_BURSTS]) free_tag = (burst_next + b) % MAX_BURSTS;
      end
      if (free_tag >= 0) begin
        ar_busy              = 1'b1;
        ar_burst             = free_tag;
        burst_next           = free_tag + 1;
        burst_used[free_tag] = 1'b1;
        ar_id                = pick(num_ids);
        ar_local             = chance(local_pct);
        ar_lines             = ar_local ? 1 : 1 + pick(max_burst);
        if (ar_lines > lines_total - issued) ar_lines = lines_total - issued;
        ar_done  = 0;
        ar_point = w_tail;
        ar_ido   = chance(ido_pct);
        ar_class = pick(NUM_CLASSES);
        ar_resp  = chance(50) ? RESP_SLVERR : RESP_DECERR;
      end
    end
    if (ar_busy && alloc_ready && (stream || force_alloc || chance(80))) begin
      int s;
      s = int'(alloc_idx);
      if (l_state[s] != L_FREE) fail("table index handed out while in use");
      last_alloc     = 1'b1;
      last_alloc_idx = s;
      alloc_valid      <= 1'b1;
      alloc.rd_idx     <= alloc_idx;
      alloc.id         <= AXI_ID_W'(ar_id);
      alloc.burst      <= BURST_TAG_W'(ar_burst);
      alloc.last       <= (ar_done == ar_lines - 1);
      alloc.point      <= seq_of(ar_point);
      alloc.ido        <= ar_ido;
      alloc.class_id   <= CLASS_W'(ar_class);
      alloc.local_only <= ar_local;
      alloc.resp       <= ar_local ? ar_resp : RESP_OKAY;
      l_state[s]   = ar_local ? L_LOCAL : L_FETCH;
      l_id[s]      = ar_id;
      l_burst[s]   = ar_burst;
      l_last[s]    = (ar_done == ar_lines - 1);
      l_point[s]   = ar_point;
      l_ido[s]     = ar_ido;
      l_class[s]   = ar_class;
      l_resp[s]    = ar_local ? ar_resp : RESP_OKAY;
      l_pulled[s]   = 1'b0;
      l_fetched[s]  = 1'b0;
      l_place_at[s] = cycle + 2 + pick(3);
      l_ready_at[s] = cycle + 2 + (idle ? fetch_delay : pick(fetch_delay + 1));
      l_order[s]   = order_count++;
      l_alloc_at[s] = cycle;
      id_queue[ar_id].push_back(s);
      if (ar_local) local_lines++;
      ar_done++;
      issued++;
      if (ar_done == ar_lines) ar_busy = 1'b0;
    end
  endtask

  // slices: one placement report and one pull answer per cycle toward this port
  task automatic drive_slices();
    int best;
    place_valid <= 1'b0;
    pdata_valid <= 1'b0;

    best = -1;
    for (int s = 0; s < RD_LINES; s++) begin
      if (l_state[s] != L_FETCH || l_place_at[s] > cycle) continue;
      if (best < 0 || l_place_at[s] < l_place_at[best]) best = s;
    end
    if (best >= 0) begin
      l_slice[best] = pick(NUM_SLICES);
      l_trk[best] = pick(NUM_RD_TRK);
      place_valid   <= 1'b1;
      place.port    <= PORT_W'(PORT);
      place.rd_idx  <= RD_IDX_W'(best);
      place.slice   <= SLICE_W'(l_slice[best]);
      place.trk     <= trk_idx_t'(l_trk[best]);
      place_sent_at[best] = cycle;
      l_state[best] = L_PLACED;
    end

    // a waiting pull is answered once its data is there, with data, an error code or a refetch
    best = -1;
    for (int s = 0; s < RD_LINES; s++) begin
      if (l_state[s] != L_PULLED || l_pdata_at[s] > cycle || l_ready_at[s] > cycle) continue;
      if (best < 0 || l_pdata_at[s] < l_pdata_at[best]) best = s;
    end
    if (best >= 0) begin
      bit        failed;
      axi_resp_e code;
      code = chance(50) ? RESP_SLVERR : RESP_DECERR;
      failed = !l_refetch[best] &&
               (!l_fetched[best] && chance(fail_pct) || l_fetched[best] && chance(fail_pct / 4));
      l_fetched[best] = 1'b1;
      pdata_valid   <= 1'b1;
      pdata.port    <= PORT_W'(PORT);
      pdata.rd_idx  <= RD_IDX_W'(best);
      pdata.refetch <= l_refetch[best];
      pdata.resp    <= failed ? code : RESP_OKAY;
      pdata_sent_at[best] = cycle;
      if (l_refetch[best]) begin
        pdata.data   <= '0;
        pdata.poison <= '0;
        l_state[best]    = L_PLACED;
        l_ready_at[best] = cycle + 2 + pick(fetch_delay + 1);
        refetches++;
      end else if (failed) begin
        pdata.data   <= '0;
        pdata.poison <= '0;
        l_state[best] = L_FAILED;
        l_resp[best]  = code;
        failed_lines++;
      end else begin
        line_data_t d;
        line_mask_t p;
        for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
        p = chance(10) ? {$urandom, $urandom} : '0;
        pdata.data   <= d;
        pdata.poison <= p;
        l_data[best]   = d;
        l_poison[best] = p;
        l_state[best]  = L_DATA;
      end
    end
  endtask

  // a pull taken in this cycle: next in order for its ID, after its point and its ready notice
  function automatic void check_pull();
    int s;
    s = int'(pull.rd_idx);
    if (pull.port != PORT_W'(PORT)) fail("pull for another port");
    if (l_state[s] != L_PLACED)
      fail($sformatf("pull of line %0d that has not been placed (state %0d)", s, l_state[s]));
    if (int'(pull.slice) != l_slice[s] || int'(pull.trk) != l_trk[s])
      fail("pull sent to the wrong tracker");
    if (!reached(s, pull_seen_at - 1))
      fail($sformatf("line %0d pulled before its ordering point", s));
    if (!l_pulled[s]) begin
      foreach (id_queue[l_id[s]][k]) begin
        int older;
        older = id_queue[l_id[s]][k];
        if (older == s) break;
        if (!l_pulled[older] && !(l_state[older] inside {L_FAILED, L_LOCAL})) begin
          fail($sformatf("line %0d pulled ahead of older line %0d of ID %0d", s, older, l_id[s]));
        end
      end
    end
    l_pulled[s]   = 1'b1;
    l_state[s]    = L_PULLED;
    l_refetch[s]  = chance(refetch_pct);
    l_pdata_at[s] = cycle + pdata_min + pick(pdata_max - pdata_min + 1);
    pulls++;
  endfunction

  // a line delivered in this cycle: the oldest of its ID, with its data, code and point
  function automatic void check_deliver();
    int s;
    s = int'(deliver.rd_idx);
    if (!id_queue.exists(
            l_id[s]
        ) || id_queue[l_id[s]].size() == 0 || id_queue[l_id[s]][0] != s) begin
      fail($sformatf("line %0d delivered out of order for ID %0d", s, l_id[s]));
    end
    if (int'(deliver.burst) != l_burst[s] || deliver.last != l_last[s])
      fail("delivered line with wrong burst tag or last");
    if (!reached(s, deliver_seen_at - 1))
      fail($sformatf("line %0d delivered before its ordering point", s));
    case (l_state[s])
      L_DATA: begin
        if (deliver.resp != RESP_OKAY) fail("data line delivered with an error code");
        if (deliver.data != l_data[s] || deliver.poison != l_poison[s])
          fail($sformatf("line %0d data mismatch", s));
      end
      L_FAILED, L_LOCAL: begin
        if (deliver.resp != l_resp[s]) fail("failed or local line delivered with the wrong code");
        if (deliver.data != '0 || deliver.poison != '0) fail("failed line delivered with data");
      end
      default: fail($sformatf("line %0d delivered in state %0d", s, l_state[s]));
    endcase
    void'(id_queue[l_id[s]].pop_front());
    if (l_last[s]) burst_used[l_burst[s]] = 1'b0;
    l_state[s] = L_FREE;
    delivered++;
    if (cycle >= window_start) window_count++;
    last_progress = cycle;
  endfunction

  initial begin
    if (!$value$plusargs("lines=%d", lines_total)) lines_total = 20000;
    if (!$value$plusargs("ids=%d", num_ids)) num_ids = 8;
    if (!$value$plusargs("max_burst=%d", max_burst)) max_burst = 8;
    if (!$value$plusargs("fetch_delay=%d", fetch_delay)) fetch_delay = 30;
    if (!$value$plusargs("pdata_min=%d", pdata_min)) pdata_min = 3;
    if (!$value$plusargs("pdata_max=%d", pdata_max)) pdata_max = 12;
    if (!$value$plusargs("fail_pct=%d", fail_pct)) fail_pct = 0;
    if (!$value$plusargs("local_pct=%d", local_pct)) local_pct = 0;
    if (!$value$plusargs("refetch_pct=%d", refetch_pct)) refetch_pct = 0;
    if (!$value$plusargs("ido_pct=%d", ido_pct)) ido_pct = 0;
    if (!$value$plusargs("pull_ready_pct=%d", pull_ready_pct)) pull_ready_pct = 100;
    if (!$value$plusargs("deliver_ready_pct=%d", deliver_ready_pct)) deliver_ready_pct = 100;
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 30;
    idle   = $test$plusargs("idle");
    stream = $test$plusargs("stream");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    fast_heads = $test$plusargs("fast_heads");
    if (!$value$plusargs("active=%d", active_len)) active_len = 300;
    if (!$value$plusargs("quiet=%d", quiet_len)) quiet_len = 600;
    if (!$value$plusargs("commit_pct=%d", commit_pct)) commit_pct = 3;
    if (!$value$plusargs("class_pct=%d", class_pct)) class_pct = 20;

    for (int s = 0; s < RD_LINES; s++) l_state[s] = L_FREE;
    for (int b = 0; b < MAX_BURSTS; b++) burst_used[b] = 1'b0;
    w_tail = 0;
    w_head = 0;
    for (int c = 0; c < NUM_CLASSES; c++) w_class[c] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) w_pend[c] = -1;
    heads           = '0;
    alloc_valid     = 1'b0;
    alloc           = '0;
    place_valid     = 1'b0;
    place           = '0;
    pdata_valid     = 1'b0;
    pdata           = '0;
    pull_ready      = 1'b0;
    deliver_ready   = 1'b0;
    window_start    = stream ? 1000 : MAX_CYCLES;
    pull_seen_at    = -1;
    deliver_seen_at = -1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    forever begin
      @(negedge clk);
      cycle++;
      if (cycle >= MAX_CYCLES - 1 || cycle > WATCHDOG || cycle - last_progress > 20000)
        fail("watchdog: no progress");

      // reset in mid-traffic abandons every line, then a line is allocated in the first cycle
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        alloc_valid   <= 1'b0;
        place_valid   <= 1'b0;
        pdata_valid   <= 1'b0;
        pull_ready    <= 1'b0;
        deliver_ready <= 1'b0;
        for (int i = 0; i < RD_LINES; i++) begin
          if (l_state[i] != L_FREE) issued--;
          l_state[i] = L_FREE;
        end
        id_queue.delete();
        for (int b = 0; b < MAX_BURSTS; b++) burst_used[b] = 1'b0;
        ar_busy = 1'b0;
        pull_seen_at = -1;
        deliver_seen_at = -1;
        w_tail = 0;
        w_head = 0;
        for (int c = 0; c < NUM_CLASSES; c++) w_class[c] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) w_pend[c] = -1;
        drive_heads();
        repeat (3) begin
          @(negedge clk);
          cycle++;
          drive_heads();
          if (pull_valid || deliver_valid || alloc_ready) fail("transfer offered during reset");
        end
        rst_n = 1'b1;
        #1;
        if (!alloc_ready) fail("no table entry offered in the first cycle after reset");
        force_alloc = 1'b1;
        drive_alloc();
        force_alloc = 1'b0;
        if (!last_alloc) fail("no allocation in the first cycle after reset");
        last_progress = cycle;
        continue;
      end

      // handshakes of the edge just taken
      if (pull_valid && pull_seen_at < 0) pull_seen_at = cycle;
      if (deliver_valid && deliver_seen_at < 0) deliver_seen_at = cycle;
      // idle: the pull leaves before the line's data has arrived, so the slice can answer it from
      // the arriving data, and the answer passes the input register straight to the port
      if (idle && pull_valid && pull_seen_at == cycle) begin
        if (cycle > l_ready_at[pull.rd_idx] || pull_seen_at <= place_sent_at[pull.rd_idx])
          fail("idle pull not sent between its placement and its data");
        bypass_checks++;
      end
      if (idle && deliver_valid && deliver_seen_at == cycle &&
          l_state[deliver.rd_idx] == L_DATA) begin
        if (pdata_sent_at[deliver.rd_idx] != cycle - 2)
          fail("idle line not delivered two cycles after its data");
        bypass_checks++;
      end

      if (fast_heads) drive_fast_heads();
      else drive_heads();
      drive_alloc();
      drive_slices();

      // ready signals for the coming edge, and the transfers they complete
      pull_ready    <= chance(pull_ready_pct);
      deliver_ready <= chance(deliver_ready_pct);
      #1;
      if (pull_valid && pull_ready) begin
        check_pull();
        pull_seen_at = -1;
      end
      if (deliver_valid && deliver_ready) begin
        check_deliver();
        deliver_seen_at = -1;
      end

      if (stream && cycle == window_start + 4000) begin
        $display("streaming: %0d lines delivered in 4000 cycles", window_count);
        if (window_count < 3600) fail("read return below 0.9 lines per cycle");
      end
      if (fast_heads) check_quiet();
      if (issued == lines_total && delivered == lines_total) break;
    end

    if (idle && bypass_checks == 0) fail("no bypass latency was measured");
    $display("lines %0d pulls %0d refetches %0d failed %0d local %0d cycles %0d", delivered, pulls,
             refetches, failed_lines, local_lines, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
