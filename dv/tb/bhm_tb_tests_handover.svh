  // inbound snoops into quarantines, same-line chains and the ownership handover

  function automatic longint longest_request();
    longint l = 0;
    for (int p = 0; p < NPORT; p++) if (u_fabric.longest(p) > l) l = u_fabric.longest(p);
    return l;
  endfunction

  task automatic bound_report();
    $display("longest request %0d cycles (bound %0d)", longest_request(), req_limit);
    if (longest_request() > req_limit)
      fail($sformatf("a request took %0d cycles, beyond the completion bound of %0d",
                     longest_request(), req_limit));
  endtask

  task automatic wait_snoop(longint x, longint n0, string what);
    longint t0 = cycle;
    while (snoops_of(x) == n0) begin
      @(posedge clk);
      if (cycle - t0 > 1000) fail($sformatf("line %h: %s never reached the fabric", x, what));
    end
  endtask

  task automatic wait_mem_write(longint x, longint w0);
    longint t0 = cycle;
    while (u_fabric.mem_writes_of(x) == w0) begin
      @(posedge clk);
      if (cycle - t0 > 2000) fail($sformatf("line %h: no memory write", x));
    end
  endtask

  function automatic void w_stop(int p, longint at);
    case (p)
      0: g_port[0].u_master.w_stop_at = at;
      1: g_port[1].u_master.w_stop_at = at;
      2: g_port[2].u_master.w_stop_at = at;
      default: g_port[3].u_master.w_stop_at = at;
    endcase
  endfunction

  function automatic longint w_beats(int p);
    case (p)
      0: return g_port[0].u_master.w_beats;
      1: return g_port[1].u_master.w_beats;
      2: return g_port[2].u_master.w_beats;
      default: return g_port[3].u_master.w_beats;
    endcase
  endfunction

  function automatic void show_snoops(string what, longint x, longint n0);
    $display("%s line %h: %0d outbound snoops", what, x, snoops_of(x) - n0);
  endfunction

  function automatic void partial_write(int p, int id, longint x, int user = 0);
    bit [63:0] st[$];
    st.push_back(64'h0000_ff00_00ff_0f00 << (id % 4));
    dev_strobed(p, mkreq(1, id, x * 64, 0, 6, 1, user), st);
  endfunction

  // an inbound snoop to the line of a read whose SR is never answered, sent at three points of the
  // quarantine, with the speculative read returning before and after the response bound
  task automatic t_inbound_quarantine();
    int delays[3] = '{100, 500, 1000};
    int latency[2] = '{600, 1100};
    int n = 0;
    set_timeout(64);
    for (int m = 0; m < 2; m++)
      for (int d = 0; d < 3; d++) begin
        longint x = coh_line(12000 + 8 * n);
        longint q0 = u_fabric.isnp_quarantined;
        longint n0 = snoops_of(x);
        longint t_s;
        longint c0 = u_fabric.isnp_count;
        mem_read_latency(latency[m]);
        u_fabric.inject(F_MISSING, x, 0, 1);
        dev(n % 4, mkreq(0, 1, x * 64, 0, 6, 1));
        wait_snoop(x, n0, "the read's SR");
        t_s = cycle;
        repeat (delays[d]) @(posedge clk);
        u_fabric.agent_op((n + 1) % 8, x, OP_STORE);
        $display("line %h: SR at %0d, memory read latency %0d, inbound INVALIDATE sent %0d cycles after the SR and done at +%0d",
                 x, t_s, latency[m], delays[d], cycle - t_s);
        if (u_fabric.isnp_count == c0) fail($sformatf("line %h: no inbound snoop was sent", x));
        if (u_fabric.isnp_quarantined == q0)
          fail($sformatf("line %h: the inbound snoop did not meet the quarantine", x));
        wait_quiet();
        mem_read_latency(160);
        n++;
      end
    fab_check();
    pass();
  endtask

  // two writes of one port to one line, and an agent load whose inbound snoop reaches the slice
  // at every offset around the first write's memory data handshake
  task automatic t_sl1_offsets();
    longint cal = slice_line(coh_line(13000), 1, 0);
    longint w0 = u_fabric.mem_writes_of(cal);
    longint t0;
    longint t_wb;
    partial_write(0, 1, cal);
    partial_write(0, 2, cal);
    t0 = cycle;
    wait_mem_write(cal, w0);
    t_wb = u_fabric.mem_w_time[cal] - t0;
    $display("first write's data handshake %0d cycles after the pair was queued", t_wb);
    wait_quiet();
    for (int d = -24; d <= 8; d++) begin
      longint x = slice_line(coh_line(13010), 1, d + 24);
      longint n0 = snoops_of(x);
      int agent = (d + 24) % 8;
      partial_write(0, 1, x);
      partial_write(0, 2, x);
      repeat (t_wb + d) @(posedge clk);
      u_fabric.agent_op(agent, x, OP_LOAD);
      wait_quiet();
      u_fabric.agent_op(agent, x, OP_LOAD);
      u_fabric.agent_op((agent + 1) % 8, x, OP_STORE);
      u_fabric.agent_op((agent + 2) % 8, x, OP_LOAD);
      $display("offset %0d: line %h, %0d outbound snoops for the two writes", d, x,
               snoops_of(x) - n0);
    end
    pass();
  endtask

  // port 0's commit head waits 500 cycles for its SRI answer in slice 0, while port 1 reads the
  // lines that port 0 owns in slice 1
  task automatic t_sl2_stuck_head();
    longint head = slice_line(coh_line(14000), 0, 0);
    longint lines[8];
    longint n0[8];
    bit over = 1'b0;
    for (int k = 0; k < 8; k++) begin
      lines[k] = slice_line(coh_line(14010), 1, k);
      n0[k] = snoops_of(lines[k]);
    end
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 500;
    partial_write(0, 0, head);
    for (int k = 0; k < 8; k++) partial_write(0, 1 + k % 4, lines[k]);
    repeat (100) @(posedge clk);
    for (int k = 0; k < 8; k++) dev(1, mkreq(0, k, lines[k] * 64, 0, 6, 1));
    wait_quiet();
    u_fabric.slow_line = -1;
    // a write's acquisition, the read's SR and one reacquire after the yield
    for (int k = 0; k < 8; k++) begin
      show_snoops("stuck head:", lines[k], n0[k]);
      if (snoops_of(lines[k]) - n0[k] > 3) over = 1'b1;
    end
    $display("longest read of port 1: %0d cycles from AR to first R beat", rd_lat_max(1));
    bound_report();
    if (over) fail("a line took more than three snoops for one write and one read");
    for (int k = 0; k < 8; k++) u_fabric.agent_op(k, lines[k], OP_LOAD);
    pass();
  endtask

  // port 0 streams partial writes to one line, each its port's commit head in turn, while port 1
  // reads the line every 300 cycles
  task automatic t_sl3_head_stream();
    longint x = coh_line(14500);
    longint pushed = 0;
    longint base_b = b_done(0);
    longint n0 = snoops_of(x);
    longint t_end = cycle + 8000;
    int reads = 0;
    while (cycle < t_end) begin
      if (pushed - (b_done(0) - base_b) < 4) begin
        partial_write(0, int'(pushed % 4), x);
        pushed++;
      end
      if (cycle % 300 == 50 && queued(1) == 0) begin
        dev(1, mkreq(0, reads % 4, x * 64, 0, 6, 1));
        reads++;
      end
      @(posedge clk);
    end
    wait_quiet();
    $display("%0d writes streamed, %0d reads, %0d outbound snoops, longest read %0d cycles from AR to first R beat",
             pushed, reads, snoops_of(x) - n0, rd_lat_max(1));
    if (reads < 10) fail("too few reads were issued during the write stream");
    bound_report();
    u_fabric.agent_op(0, x, OP_LOAD);
    pass();
  endtask

  // the first write of a two-write chain fails on CLEAN to its SRI, times out, or skips its snoop
  task automatic sl4_case(int kind, longint x);
    longint n0 = snoops_of(x);
    longint w0 = u_fabric.mem_writes_of(x);
    int s = m_slice_of(x);
    int want = kind < 2 ? 2 : 1;
    string names[3] = '{"CLEAN on SRI", "missing answer", "non-snooped"};
    if (kind < 2) begin
      u_fabric.agent_op(kind + 1, x, OP_LOAD);
      u_fabric.inject(kind == 0 ? F_CLEAN_INV : F_MISSING, x, 0, 2);
      partial_write(0, 1, x);
      wait_snoop(x, n0, "the first write's SRI");
      repeat (4) @(posedge clk);
      partial_write(0, 2, x);
    end else begin
      // the agent loads the line from memory after the first write, while a second write that
      // skipped its SRI would still be held at the home node
      partial_write(0, 1, x, user_of(0, 0, 0, 1, 0));
      partial_write(0, 2, x);
      wait_mem_write(x, w0);
      mem_hold(s, 1'b1, x);
      fork
        u_fabric.agent_op(3, x, OP_LOAD);
        begin
          repeat (200) @(posedge clk);
          mem_hold(s, 1'b0, x);
        end
      join
    end
    wait_quiet();
    show_snoops(names[kind], x, n0);
    if (snoops_of(x) - n0 != want)
      fail($sformatf("line %h (%s first): %0d outbound snoops, expected %0d", x, names[kind],
                     snoops_of(x) - n0, want));
    u_fabric.agent_op(4, x, OP_LOAD);
    u_fabric.agent_op(5, x, OP_STORE);
  endtask

  task automatic t_sl4_failed_first();
    sl4_case(0, coh_line(15000));
    sl4_case(1, coh_line(15008));
    sl4_case(2, (NSH_BASE >> 6) + 80);
    fab_check();
    bound_report();
    pass();
  endtask

  // 16 owned lines of slice 2 behind a stalled head, all snooped at once so that the answers
  // queue; no line may see a new SI or SRI before its answer
  task automatic t_sl5_answers_queued();
    longint head = slice_line(coh_line(15100), 0, 0);
    longint lines[16];
    longint rel0 = u_fabric.isnp_released;
    for (int k = 0; k < 16; k++) lines[k] = slice_line(coh_line(15110), 2, k);
    for (int k = 0; k < 4; k++) u_fabric.agent_op(k, lines[4 * k], OP_STORE);
    u_fabric.release_order = 1'b1;
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 480;
    partial_write(0, 0, head);
    for (int k = 0; k < 16; k++) partial_write(0, 1 + k % 4, lines[k]);
    repeat (150) @(posedge clk);
    for (int k = 0; k < 16; k++) begin
      automatic int kk = k;
      fork
        u_fabric.agent_op(kk % 8, lines[kk], kk % 2 == 0 ? OP_STORE : OP_LOAD);
      join_none
    end
    wait fork;
    wait_quiet();
    u_fabric.slow_line = -1;
    $display("inbound snoops answered RELEASED: %0d", u_fabric.isnp_released - rel0);
    if (u_fabric.isnp_released - rel0 < 16)
      fail($sformatf("%0d of 16 inbound snoops to owned lines answered RELEASED",
                     u_fabric.isnp_released - rel0));
    for (int k = 0; k < 16; k++) u_fabric.agent_op((k + 3) % 8, lines[k], OP_LOAD);
    u_fabric.release_order = 1'b0;
    bound_report();
    pass();
  endtask

  // a write that owns a CPU-dirty line yields to a passed read while memory holds its write-back
  // of the CPU line, then the same with W backpressure on every cycle in four
  task automatic t_c2_yield_refresh();
    for (int k = 0; k < 8; k++) begin
      longint head = slice_line(coh_line(15500), 0, k);
      longint x = slice_line(coh_line(15520), 1, k);
      longint n0 = snoops_of(x);
      u_fabric.agent_op(k % 8, x, OP_STORE);
      u_fabric.slow_line = head;
      u_fabric.slow_latency = 480;
      if (k >= 4) mem_pressure(0, 75, 0, 0);
      partial_write(0, 0, head);
      partial_write(0, 1, x);
      repeat (100) @(posedge clk);
      if (k < 4) mem_hold(1, 1'b1, x);
      dev(1, mkreq(0, k, x * 64, 0, 6, 1));
      repeat (300 + 50 * k) @(posedge clk);
      mem_hold(1, 1'b0, x);
      wait_quiet();
      mem_pressure(0, 0, 0, 0);
      show_snoops("yield with a held CPU line:", x, n0);
      u_fabric.agent_op((k + 1) % 8, x, OP_LOAD);
    end
    u_fabric.slow_line = -1;
    bound_report();
    pass();
  endtask

  // port 0 owns 60 lines behind a head stalled for 480 cycles, and ports 1 to 3 keep reading them
  task automatic t_c3_owned_stream();
    longint head = slice_line(coh_line(16000), 0, 0);
    longint lines[$];
    longint t_end;
    longint b0 = b_done(0);
    int n = 0;
    for (int s = 1; s < 4; s++)
      for (int k = 0; k < 20; k++) lines.push_back(slice_line(coh_line(16010), s, k));
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 480;
    partial_write(0, 0, head);
    foreach (lines[i]) partial_write(0, 1 + i % 4, lines[i]);
    repeat (120) @(posedge clk);
    t_end = cycle + 3000;
    while (cycle < t_end) begin
      for (int p = 1; p < NPORT; p++)
        if (queued(p) < 2) begin
          dev(p, mkreq(0, n % 16, lines[$urandom % lines.size()] * 64, 0, 6, 1));
          n++;
        end
      @(posedge clk);
    end
    wait_quiet();
    u_fabric.slow_line = -1;
    $display("%0d reads against %0d owned lines, %0d writes of port 0 completed", n, lines.size(),
             b_done(0) - b0);
    for (int p = 0; p < NPORT; p++)
      $display("port %0d: longest request %0d cycles", p, u_fabric.longest(p));
    bound_report();
    foreach (lines[i]) u_fabric.agent_op(i % 8, lines[i], OP_LOAD);
    pass();
  endtask

  // a line whose memory write has passed its AW handshake and waits for its W
  function automatic bit mem_w_waiting(int s, longint x);
    foreach (u_fabric.mw_line_q[s][i]) if (u_fabric.mw_line_q[s][i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // port 0's write owns x with a CPU line held, behind its stalled head. a passed read of another
  // port waits for x until the write yields, and memory holds the refresh of the CPU line. an agent
  // load of x reaches the slice while the refresh waits, so its answer ends the hold and the read
  // issues SR, which is never answered
  task automatic c4_case(int reader, int agent, longint x, output longint t_read,
                         output longint t_yield, output longint t_load);
    int s = m_slice_of(x);
    longint t0;
    mem_hold(s, 1'b1, x);
    u_fabric.inject(F_MISSING, x, 0, 1);
    dev(reader, mkreq(0, agent, x * 64, 0, 6, 1));
    t_read = cycle;
    t0 = cycle;
    while (!mem_w_waiting(s, x)) begin
      @(posedge clk);
      if (cycle - t0 > 1000)
        fail($sformatf("line %h: the owned write never yielded to the passed read", x));
    end
    t_yield = cycle;
    repeat (10) @(posedge clk);
    t_load = cycle;
    fork
      u_fabric.agent_op(agent, x, OP_LOAD);
    join_none
    repeat (40) @(posedge clk);
    mem_hold(s, 1'b0, x);
  endtask

  // at a timeout of 64, port 0's head waits for a quarantine of its line, and its next two writes
  // meet the case of c4_case on lines of two other slices, the second read 740 cycles after the
  // first, so that the writes wait out one read's quarantine after the other
  task automatic t_c4_yield_quarantine();
    longint x1 = slice_line(coh_line(16500), 0, 0);
    longint x[2];
    longint t_read[2];
    longint t_yield[2];
    longint t_load[2];
    int readers[2] = '{1, 3};
    int bad = 0;
    x[0] = slice_line(coh_line(16500), 1, 0);
    x[1] = slice_line(coh_line(16500), 2, 0);
    set_timeout(64);
    for (int k = 0; k < 2; k++) u_fabric.agent_op(k, x[k], OP_STORE);
    u_fabric.inject(F_MISSING, x1, 0, 1);
    dev(2, mkreq(0, 1, x1 * 64, 0, 6, 1));
    wait_snoop(x1, snoops_of(x1), "the read's SR");
    partial_write(0, 1, x1);
    partial_write(0, 2, x[0]);
    partial_write(0, 3, x[1]);
    repeat (60) @(posedge clk);
    fork
      c4_case(readers[0], 4, x[0], t_read[0], t_yield[0], t_load[0]);
      begin
        repeat (740) @(posedge clk);
        c4_case(readers[1], 5, x[1], t_read[1], t_yield[1], t_load[1]);
      end
    join
    wait_quiet();

    for (int k = 0; k < 2; k++) begin
      int left = u_fabric.drop_faults(x[k]);
      int sr_n = int'(srs_of(x[k]));
      string taken = "taken";
      if (left > 0) taken = "not taken";
      $display("line %h (slice %0d): read queued at %0d, refresh of the yield at +%0d, agent load at +%0d, %0d outbound snoops of which %0d SR, SR fault %s",
               x[k], m_slice_of(x[k]), t_read[k], t_yield[k] - t_read[k], t_load[k] - t_read[k],
               snoops_of(x[k]), sr_n, taken);
      if (u_fabric.snoop_times.exists(x[k]))
        foreach (u_fabric.snoop_times[x[k]][i])
          $display("  outbound snoop %0d at cycle %0d (%0d from the read)", i,
                   u_fabric.snoop_times[x[k]][i], u_fabric.snoop_times[x[k]][i] - t_read[k]);
      if (sr_n != 1 || left > 0) bad++;
    end
    show_snoops("head's line", x1, 0);
    fab_check();
    bound_report();
    if (bad > 0) fail($sformatf("%0d of 2 lines did not issue exactly one SR and take its fault", bad));
    u_fabric.agent_op(0, x1, OP_LOAD);
    for (int k = 0; k < 2; k++) u_fabric.agent_op(6, x[k], OP_LOAD);
    pass();
  endtask

  // the quarantine end: at most 16 cycles after the later of the response bound of fabric rule 5
  // and the return of the speculative read (Snoop timeout and quarantine). the next snoop of the
  // line may follow the end by the cycles that an idle read may take from its AR handshake to its
  // SR handshake, which the idle read figure (first R beat within 176 cycles, memory R 160 cycles
  // after its AR, the speculative read presented no earlier than the cycle after the SR) leaves
  localparam int H3_END_SLACK = 16;
  localparam int H3_ISSUE = 176 - 160 - 1;
  localparam int H3_BOUND = 1024;

  longint h3_worst = -1000000;
  int h3_over = 0;
  int h3_lines = 0;

  // lines y each get a read whose SR is never answered, or answered MODIFIED late_at cycles after
  // its handshake, then a second read of another port that waits for the quarantine. the second
  // read's SR is checked against the end of the first one's quarantine
  task automatic h3_case(string what, longint y[$], int late_at, int mem_latency);
    longint n0[$];
    longint t_a[$];
    int left = 0;
    int channel_max = 0;
    longint case_worst = -1000000;
    foreach (y[k]) begin
      if (late_at > 0) u_fabric.agent_op(k % 8, y[k], OP_STORE);
      n0.push_back(snoops_of(y[k]));
      if (late_at > 0) u_fabric.inject(F_LATE, y[k], late_at, 1);
      else u_fabric.inject(F_MISSING, y[k], 0, 1);
    end
    mem_read_latency(mem_latency);
    foreach (y[k]) dev(k % 4, mkreq(0, k, y[k] * 64, 0, 6, 1));
    foreach (y[k]) wait_snoop(y[k], n0[k], "the first read's SR");
    // the speculative reads are presented by now, so the second reads get the usual latency
    repeat (4) @(posedge clk);
    mem_read_latency(160);
    repeat (50) @(posedge clk);
    foreach (y[k]) dev((k + 1) % 4, mkreq(0, 16 + k, y[k] * 64, 0, 6, 1));
    wait_quiet();
    wait_fabric();

    foreach (y[k]) begin
      int s = m_slice_of(y[k]);
      longint t_first = u_fabric.snoop_times[y[k]][n0[k]];
      longint t_ret = u_fabric.spec_return(s, y[k], t_first, cycle);
      longint t_ref = t_first + H3_BOUND > t_ret ? t_first + H3_BOUND : t_ret;
      longint t_next;
      longint limit;
      int channel = 0;
      left += u_fabric.drop_faults(y[k]);
      if (snoops_of(y[k]) < n0[k] + 2)
        fail($sformatf("line %h: the waiting read issued no SR", y[k]));
      t_next = u_fabric.snoop_times[y[k]][n0[k] + 1];
      // the snoop channel takes one handshake per cycle, so a waiting read of another line of the
      // slice that takes the channel after the later of the two points delays this one by a cycle
      foreach (y[j])
        if (j != k && m_slice_of(y[j]) == s && u_fabric.snoop_times[y[j]].size() > n0[j] + 1 &&
            u_fabric.snoop_times[y[j]][n0[j] + 1] >= t_ref &&
            u_fabric.snoop_times[y[j]][n0[j] + 1] < t_next)
          channel++;
      if (channel > channel_max) channel_max = channel;
      limit = t_ref + H3_END_SLACK + H3_ISSUE + channel;
      if (y.size() == 1 || t_next - t_ref - H3_END_SLACK > case_worst)
        $display("%s: line %h, first SR at %0d, speculative read back at +%0d, waiting read's SR at +%0d, %0d cycles after the latest end (allowance %0d)",
                 what, y[k], t_first, t_ret - t_first, t_next - t_first,
                 t_next - t_ref - H3_END_SLACK, H3_ISSUE + channel);
      if (t_next - t_ref - H3_END_SLACK > case_worst) case_worst = t_next - t_ref - H3_END_SLACK;
      if (t_next < t_ref) begin
        $display("line %h: the waiting read snooped %0d cycles before the quarantine could end", y[k],
                 t_ref - t_next);
        h3_over++;
      end
      if (t_next > limit) h3_over++;
      if (late_at > 0 && (!u_fabric.mem_w_times.exists(y[k]) || u_fabric.mem_w_times[y[k]].size() == 0 ||
                          u_fabric.mem_w_times[y[k]][0] >= t_first + H3_BOUND))
        fail($sformatf("line %h: no refresh of the late MODIFIED inside the quarantine", y[k]));
      h3_lines++;
    end
    if (left > 0) fail($sformatf("%s: %0d faults were not taken by the first reads", what, left));
    if (case_worst > h3_worst) h3_worst = case_worst;
    $display("%s: %0d lines, worst waiting read's SR %0d cycles after the latest end, %0d snoops of the slice between",
             what, y.size(), case_worst, channel_max);
    foreach (y[k]) u_fabric.agent_op((k + 2) % 8, y[k], OP_LOAD);
  endtask

  task automatic t_h3_quarantine_end();
    longint y[$];
    set_timeout(64);
    y = '{slice_line(coh_line(23000), 1, 0)};
    h3_case("missing answer", y, 0, 160);
    y = '{slice_line(coh_line(23000), 1, 1)};
    h3_case("missing answer, speculative read back after the bound", y, 0, 1100);
    y = '{slice_line(coh_line(23000), 3, 0)};
    h3_case("MODIFIED 500 cycles after the SR", y, 500, 160);
    y.delete();
    for (int k = 0; k < 16; k++) y.push_back(slice_line(coh_line(23100), 2, k));
    h3_case("missing answers on 16 lines of one slice", y, 0, 160);
    y.delete();
    for (int k = 0; k < 16; k++) y.push_back(slice_line(coh_line(23200), 2, k));
    h3_case("MODIFIED on 16 lines of one slice, 990 cycles after each SR", y, 990, 160);
    $display("%0d lines, worst waiting read's SR %0d cycles after the latest quarantine end (allowance %0d), %0d over",
             h3_lines, h3_worst, H3_ISSUE, h3_over);
    fab_check();
    bound_report();
    if (h3_over > 0)
      fail($sformatf("%0d waiting reads snooped outside the quarantine end allowed by the specification",
                     h3_over));
    pass();
  endtask

  // a write that is not its port's head owns its line and yields to passed reads while its last W
  // beat is held back; the beat then arrives without WLAST and the burst is aborted, while reads
  // of the line keep arriving
  task automatic t_c6_abort_after_yield();
    longint head = slice_line(coh_line(17000), 0, 0);
    longint x = slice_line(coh_line(17010), 1, 0);
    longint n0;
    longint t0;
    int reads = 0;
    req_t r;
    for (int k = 1; (x & 63) == 63; k++) x = slice_line(coh_line(17010), 1, k);
    n0 = snoops_of(x);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 480;
    w_stop(0, w_beats(0) + 2);
    partial_write(0, 0, head);
    r = mkreq(1, 1, x * 64, 1, 6, 1);
    r.bad_last = 2;
    dev(0, r);
    repeat (100) @(posedge clk);
    t0 = cycle;
    while (cycle < t0 + 1500) begin
      if (cycle == t0 + 420) w_stop(0, -1);
      if (queued(1) == 0 && (cycle - t0) % 80 == 0) begin
        dev(1, mkreq(0, reads % 8, x * 64, 0, 6, 1));
        reads++;
      end
      @(posedge clk);
    end
    w_stop(0, -1);
    wait_quiet();
    u_fabric.slow_line = -1;
    show_snoops("aborted after a yield:", x, n0);
    $display("%0d reads of the line, longest %0d cycles from AR to first R beat", reads,
             rd_lat_max(1));
    check_record(3, 0, 1, x * 64);
    bound_report();
    u_fabric.agent_op(0, x, OP_LOAD);
    u_fabric.agent_op(1, x + 1, OP_LOAD);
    pass();
  endtask

  // two writes of one port to one line: the second takes the line from the first without a snoop
  task automatic t_handover_same_port();
    bit over = 1'b0;
    for (int k = 0; k < 8; k++) begin
      longint x = coh_line(17100 + 4 * k);
      longint n0 = snoops_of(x);
      if (k % 4 == 3) u_fabric.agent_op(k % 8, x, OP_STORE);
      if (k % 2 == 0) begin
        partial_write(0, 1, x);
        partial_write(0, 2, x);
      end else begin
        dev(0, mkreq(1, 1, x * 64, 0, 6, 1));
        dev(0, mkreq(1, 2, x * 64, 0, 6, 1));
      end
      wait_quiet();
      show_snoops("two writes of port 0:", x, n0);
      if (snoops_of(x) - n0 != 1) over = 1'b1;
      u_fabric.agent_op((k + 1) % 8, x, OP_LOAD);
    end
    if (over) fail("a pair of writes to one line took more than one outbound snoop");
    bound_report();
    pass();
  endtask

  // writes of two ports to one line in the same cycle
  task automatic t_handover_two_ports();
    bit over = 1'b0;
    for (int k = 0; k < 8; k++) begin
      longint x = coh_line(17200 + 4 * k);
      longint n0 = snoops_of(x);
      if (k % 4 == 3) u_fabric.agent_op(k % 8, x, OP_STORE);
      partial_write(k % 4, 1, x);
      partial_write((k + 1) % 4, 2, x);
      wait_quiet();
      show_snoops("writes of two ports:", x, n0);
      if (snoops_of(x) - n0 != 1) over = 1'b1;
      u_fabric.agent_op((k + 1) % 8, x, OP_LOAD);
    end
    if (over) fail("two writes to one line took more than one outbound snoop");
    bound_report();
    pass();
  endtask

  // an agent load reaches the slice while the first of two writes is writing back, so the
  // second write must snoop again
  task automatic t_handover_agent_load();
    for (int k = 0; k < 8; k++) begin
      longint x = coh_line(17300 + 4 * k);
      longint n0 = snoops_of(x);
      int s = m_slice_of(x);
      mem_hold(s, 1'b1, x);
      partial_write(0, 1, x);
      partial_write(0, 2, x);
      wait_snoop(x, n0, "the first write's SRI");
      repeat (u_fabric.snp_latency + 4) @(posedge clk);
      fork
        u_fabric.agent_op(k % 8, x, OP_LOAD);
        begin
          repeat (60) @(posedge clk);
          mem_hold(s, 1'b0, x);
        end
      join
      wait_quiet();
      show_snoops("agent load between two writes:", x, n0);
      if (snoops_of(x) - n0 != 2)
        fail($sformatf("line %h: %0d outbound snoops, expected 2 because an inbound snoop waited on the first write",
                       x, snoops_of(x) - n0));
      u_fabric.agent_op(k % 8, x, OP_LOAD);
      u_fabric.agent_op((k + 1) % 8, x, OP_STORE);
    end
    bound_report();
    pass();
  endtask

  function automatic longint srs_of(longint line);
    return u_fabric.line_srs.exists(line) ? u_fabric.line_srs[line] : 0;
  endfunction

  // port 0 writes x twice. the first write commits and its write-back is held while an agent load
  // of x waits on it, and inbound snoops to eight lines that port 1 owns behind a stalled head and
  // to seven lines read before arrive just ahead of the write-back's release, so the answer to x
  // can queue behind theirs while the second write waits for x. the fabric model fails an answer
  // that reaches it behind an outbound snoop of its line sent while it was open
  task automatic t_m6_successor_queued();
    int rounds = 0;
    int built = 0;
    int queued_rounds = 0;
    int snoop_first = 0;
    longint v0 = u_fabric.order_violations;
    for (int off = 0; off <= 46; off += 2) begin
      longint base = coh_line(18000 + 128 * rounds);
      longint head = slice_line(base, 0, 0);
      longint x = slice_line(base, 1, 0);
      longint owned[8];
      longint read[7];
      longint n0;
      longint t_wb, t_hs, t_ans, t_next;
      int ahead;
      for (int k = 0; k < 8; k++) owned[k] = slice_line(base, 1, 1 + k);
      for (int k = 0; k < 7; k++) read[k] = slice_line(base, 1, 9 + k);

      // lines the bridge has read, so that an agent store sends an inbound INVALIDATE
      for (int k = 0; k < 7; k++) dev(2, mkreq(0, k % 4, read[k] * 64, 0, 6, 1));
      wait_quiet();

      // port 1 owns eight lines behind its stalled head, port 0 writes x twice
      u_fabric.slow_line = head;
      u_fabric.slow_latency = 480;
      partial_write(1, 0, head);
      for (int k = 0; k < 8; k++) partial_write(1, 1 + k % 4, owned[k]);
      n0 = snoops_of(x);
      mem_hold(1, 1'b1, x);
      partial_write(0, 1, x);
      partial_write(0, 2, x);
      wait_snoop(x, n0, "the first write's SRI");
      repeat (u_fabric.snp_latency + 40) @(posedge clk);

      // the agent load waits on the held write-back, then the other snoops arrive together
      fork
        u_fabric.agent_op(0, x, OP_LOAD);
      join_none
      repeat (20) @(posedge clk);
      for (int k = 0; k < 8; k++) begin
        automatic int kk = k;
        fork
          u_fabric.agent_op(1 + kk % 7, owned[kk], kk % 2 == 0 ? OP_LOAD : OP_STORE);
        join_none
      end
      for (int k = 0; k < 7; k++) begin
        automatic int kk = k;
        fork
          u_fabric.agent_op(1 + kk % 7, read[kk], OP_STORE);
        join_none
      end
      repeat (off) @(posedge clk);
      mem_hold(1, 1'b0, x);
      wait fork;
      wait_quiet();
      u_fabric.slow_line = -1;

      if (u_fabric.mem_w_times[x].size() == 0 || u_fabric.isnp_times[x].size() == 0 ||
          u_fabric.answer_times[x].size() == 0)
        fail($sformatf("line %h: no write-back, inbound snoop or answer seen", x));
      t_wb = u_fabric.mem_w_times[x][0];
      t_hs = u_fabric.isnp_times[x][0];
      t_ans = u_fabric.answer_times[x][0];
      t_next = u_fabric.snoop_times[x].size() > 1 ? u_fabric.snoop_times[x][1] : -1;
      // the first write has committed, so its answer follows its data handshake
      if (t_hs < t_wb && t_ans <= t_wb)
        fail($sformatf("line %h: inbound answer at cycle %0d, not after the committed write's data handshake at cycle %0d",
                       x, t_ans, t_wb));
      ahead = u_fabric.answers_between(1, t_wb, t_ans);
      if (t_hs < t_wb) built++;
      if (ahead > 0) queued_rounds++;
      if (t_next >= 0 && t_next < t_ans) snoop_first++;
      $display("offset %0d: line %h, answer %s %0d cycles after the first write's data handshake, behind %0d other answers, %0d outbound snoops, %s",
               off, x, u_fabric.answer_codes[x][0] ? "RELEASED" : "MISS", t_ans - t_wb, ahead,
               snoops_of(x) - n0, t_next < 0 ? "no second snoop" :
               $sformatf("the second %0d cycles after the answer", t_next - t_ans));
      for (int k = 0; k < 8; k++) u_fabric.agent_op((k + 3) % 8, owned[k], OP_LOAD);
      u_fabric.agent_op(5, x, OP_STORE);
      u_fabric.agent_op(6, x, OP_LOAD);
      rounds++;
    end
    $display("%0d rounds, %0d with the inbound snoop waiting on the held write-back, %0d with other answers sent between the data handshake and the answer, %0d with the second write's snoop ahead of the answer, %0d answers out of order",
             rounds, built, queued_rounds, snoop_first, u_fabric.order_violations - v0);
    if (built == 0) fail("no inbound snoop reached the slice ahead of the held write-back");
    bound_report();
    pass();
  endtask

  // at a timeout of 64 port 0's head waits for the quarantine of its line in slice 0, while port 1
  // reads eight lines of slice 1 that port 0 owns behind it, in two groups 500 cycles apart, and
  // every SR to those lines would time out. a read elected while the bridge holds its line skips
  // its SR, so the lines see no SR and keep the one SRI of their write
  task automatic t_c4_yield_no_snoop();
    longint head = slice_line(coh_line(19000), 0, 0);
    longint y[8];
    longint n0[8];
    longint sr0[8];
    longint h0;
    int left = 0;
    int bad = 0;
    set_timeout(64);
    for (int k = 0; k < 8; k++) begin
      y[k] = slice_line(coh_line(19010), 1, k);
      n0[k] = snoops_of(y[k]);
      sr0[k] = srs_of(y[k]);
    end
    h0 = snoops_of(head);
    u_fabric.inject(F_MISSING, head, 0, 1);
    dev(2, mkreq(0, 1, head * 64, 0, 6, 1));
    wait_snoop(head, h0, "the read's SR");
    partial_write(0, 1, head);
    for (int k = 0; k < 8; k++) partial_write(0, 2 + k % 4, y[k]);
    for (int k = 0; k < 8; k++) u_fabric.inject(F_MISSING, y[k], 0, 1);
    repeat (100) @(posedge clk);
    for (int k = 0; k < 4; k++) dev(1, mkreq(0, k, y[k] * 64, 0, 6, 1));
    repeat (500) @(posedge clk);
    for (int k = 4; k < 8; k++) dev(1, mkreq(0, k, y[k] * 64, 0, 6, 1));
    wait_quiet();

    // an SR fault that was never taken means the line saw no SR
    for (int k = 0; k < 8; k++) left += u_fabric.drop_faults(y[k]);
    for (int k = 0; k < 8; k++) begin
      $display("yielded line %h: %0d outbound snoops, %0d of them SR", y[k], snoops_of(y[k]) - n0[k],
               srs_of(y[k]) - sr0[k]);
      if (srs_of(y[k]) != sr0[k] || snoops_of(y[k]) - n0[k] != 1) bad++;
    end
    $display("SR faults taken on the yielded lines: %0d of 8", 8 - left);
    $display("longest read of port 1: %0d cycles from AR to first R beat", rd_lat_max(1));
    fab_check();
    bound_report();
    if (bad > 0)
      fail($sformatf("%0d of 8 lines read past YIELD_LIMIT from an owned write saw an SR or more than the write's one SRI",
                     bad));
    for (int k = 0; k < 8; k++) u_fabric.agent_op(k, y[k], OP_LOAD);
    u_fabric.agent_op(0, head, OP_LOAD);
    pass();
  endtask
