  // inbound snoops around a yield, and inbound answers behind a stream of misses

  // the election's wait limit for passed reads (Requests that meet, Election)
  localparam int YIELD_LIMIT = 256;
  // the passed read's wait at which the agent loads the line, and at which the write-back of the
  // released write's CPU line is let through
  localparam int H2_LOAD_AT = 200;
  localparam int H2_RELEASE_AT = YIELD_LIMIT + 70;

  // consecutive coherent lines from n on, neither of them in slice 0
  function automatic longint h2_first_line(int n);
    longint x = coh_line(n);
    while (m_slice_of(x) == 0 || m_slice_of(x + 1) == 0) x++;
    return x;
  endfunction

  // port 0's write W owns x with a CPU line held, behind its stalled head. a passed read of another
  // port waits for x, and an agent load of x releases W before the read has waited YIELD_LIMIT
  // cycles. memory holds the write-back of W's CPU line, and with it the RELEASED answer, until the
  // read has waited past the limit, so the read ranks ahead of the released write and, the hold
  // being ended by the answer, issues SR. that SR is answered after the timeout
  task automatic h2_case(int reader, int agent, longint x, output longint t_read,
                         output longint t_load);
    int s = m_slice_of(x);
    u_fabric.inject(F_LATE, x, 0, 1);
    dev(reader, mkreq(0, agent, x * 64, 0, 6, 1));
    t_read = cycle;
    repeat (H2_LOAD_AT) @(posedge clk);
    mem_hold(s, 1'b1, x);
    t_load = cycle;
    fork
      u_fabric.agent_op(agent, x, OP_LOAD);
    join_none
    repeat (H2_RELEASE_AT - H2_LOAD_AT) @(posedge clk);
    mem_hold(s, 1'b0, x);
  endtask

  // a strict port's commit head waits for a quarantine in slice 0 while the port's next two writes
  // own consecutive lines elsewhere. each line meets the case of h2_case, the second 740 cycles
  // after the first, so that the writes wait out one quarantine after the other
  task automatic t_h2_inbound_around_yield();
    longint head = slice_line(coh_line(20000), 0, 0);
    longint x[2];
    longint t_read[2];
    longint t_load[2];
    int readers[2] = '{1, 3};
    longint h0;
    int bad = 0;
    set_timeout(64);
    x[0] = h2_first_line(20016);
    x[1] = x[0] + 1;
    for (int k = 0; k < 2; k++) u_fabric.agent_op(k, x[k], OP_STORE);

    // the head waits for a read of port 2 whose SR is never answered
    h0 = snoops_of(head);
    u_fabric.inject(F_MISSING, head, 0, 1);
    dev(2, mkreq(0, 1, head * 64, 0, 6, 1));
    wait_snoop(head, h0, "the read's SR");
    partial_write(0, 1, head);
    partial_write(0, 2, x[0]);
    partial_write(0, 3, x[1]);
    repeat (60) @(posedge clk);
    fork
      h2_case(readers[0], 4, x[0], t_read[0], t_load[0]);
      begin
        repeat (740) @(posedge clk);
        h2_case(readers[1], 5, x[1], t_read[1], t_load[1]);
      end
    join
    wait_quiet();

    for (int k = 0; k < 2; k++) begin
      int left = u_fabric.drop_faults(x[k]);
      int sr_n = int'(srs_of(x[k]));
      int rel = u_fabric.answer_codes.exists(x[k]) && u_fabric.answer_codes[x[k]].size() > 0 ?
                u_fabric.answer_codes[x[k]][0] : -1;
      string answer = rel < 0 ? "none" : "MISS";
      string taken = "taken";
      if (rel > 0) answer = "RELEASED";
      if (left > 0) taken = "not taken";
      $display("line %h (slice %0d): read queued at %0d, agent load %0d cycles later, %0d outbound snoops of which %0d SR, inbound answer %s, SR fault %s",
               x[k], m_slice_of(x[k]), t_read[k], t_load[k] - t_read[k], snoops_of(x[k]), sr_n,
               answer, taken);
      if (u_fabric.snoop_times.exists(x[k]))
        foreach (u_fabric.snoop_times[x[k]][i])
          $display("  outbound snoop %0d at cycle %0d (%0d from the read)", i,
                   u_fabric.snoop_times[x[k]][i], u_fabric.snoop_times[x[k]][i] - t_read[k]);
      if (rel != 1) begin
        $display("line %h: the agent load was not answered RELEASED", x[k]);
        bad++;
      end
      if (sr_n != 1) begin
        $display("line %h: %0d SRs, expected the passed read's one SR after the released write's answer",
                 x[k], sr_n);
        bad++;
      end
      if (left > 0) bad++;
    end
    $display("longest read of port %0d %0d cycles, of port %0d %0d cycles, from AR to first R beat",
             readers[0], rd_lat_max(readers[0]), readers[1], rd_lat_max(readers[1]));
    fab_check();
    // with +contention the contention bound replaces the completion bound
    if (!cb_on) bound_report();
    if (bad > 0) fail($sformatf("%0d checks of the two yielded lines failed, see above", bad));
    for (int k = 0; k < 2; k++) u_fabric.agent_op(6, x[k], OP_LOAD);
    u_fabric.agent_op(7, head, OP_LOAD);
    pass();
  endtask

  // port 0 owns eight lines of slice 2 behind its stalled head, every other one with a CPU line
  // held, and agents snoop all eight at once so that their RELEASED answers queue, half of them
  // behind the write-back of the CPU line. the fabric then sends inbound READs to lines of slice 2
  // that the bridge has never touched, one per cycle for ISNP_STREAM cycles, each answered MISS.
  // the inbound answer check of pass() must hold for the RELEASED answers as for the others
  localparam int ISNP_STREAM = 400;
  localparam int ISNP_OWNED = 8;

  task automatic t_isnp_miss_stream();
    longint head = slice_line(coh_line(21000), 0, 0);
    longint owned[ISNP_OWNED];
    longint fresh[$];
    longint rel0 = u_fabric.isnp_released;
    longint c0;
    longint t0, t_end;
    longint first_hs = -1;
    longint last_hs = -1;
    longint handshakes = 0;
    int released_fresh = 0;
    int lost = 0;
    longint line = slice_line(coh_line(22000), 2, 0);
    for (int k = 0; k < ISNP_OWNED; k++) owned[k] = slice_line(coh_line(21010), 2, k);
    while (fresh.size() < ISNP_STREAM) begin
      if (m_slice_of(line) == 2) fresh.push_back(line);
      line++;
    end

    for (int k = 0; k < ISNP_OWNED; k += 2) u_fabric.agent_op(k, owned[k], OP_STORE);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 480;
    partial_write(0, 0, head);
    for (int k = 0; k < ISNP_OWNED; k++) partial_write(0, 1 + k % 4, owned[k]);
    repeat (150) @(posedge clk);

    // the owned lines first, then the stream behind them
    for (int k = 0; k < ISNP_OWNED; k++) begin
      automatic int kk = k;
      fork
        u_fabric.agent_op(kk, owned[kk], kk % 2 == 0 ? OP_STORE : OP_LOAD);
      join_none
    end
    @(posedge clk);
    c0 = u_fabric.isnp_count;
    t0 = cycle;
    for (int i = 0; i < ISNP_STREAM; i++) begin
      automatic int ii = i;
      fork
        begin
          int resp;
          bit ok;
          u_fabric.probe(fresh[ii], resp, ok);
          if (!ok) lost++;
          else if (resp != 0) released_fresh++;
        end
      join_none
      @(posedge clk);
    end
    t_end = cycle;
    wait fork;
    wait_quiet();
    u_fabric.slow_line = -1;

    foreach (fresh[i])
      if (u_fabric.isnp_times.exists(fresh[i]) && u_fabric.isnp_times[fresh[i]].size() > 0) begin
        automatic longint t = u_fabric.isnp_times[fresh[i]][0];
        if (first_hs < 0 || t < first_hs) first_hs = t;
        if (t > last_hs) last_hs = t;
        handshakes++;
      end
    $display("stream of %0d inbound READs queued over cycles %0d to %0d, handshakes over cycles %0d to %0d (%.2f per cycle)",
             ISNP_STREAM, t0, t_end, first_hs, last_hs,
             last_hs > first_hs ? real'(handshakes) / real'(last_hs - first_hs + 1) : 0.0);
    for (int k = 0; k < ISNP_OWNED; k++) begin
      automatic longint t_hs;
      automatic longint t_ans;
      if (!u_fabric.isnp_times.exists(owned[k]) || !u_fabric.answer_times.exists(owned[k]))
        fail($sformatf("owned line %h: no inbound snoop or answer seen", owned[k]));
      t_hs = u_fabric.isnp_times[owned[k]][0];
      t_ans = u_fabric.answer_times[owned[k]][0];
      $display("owned line %h: inbound handshake at %0d, answer %s after %0d cycles, %0d answers of the slice sent in between",
               owned[k], t_hs, u_fabric.answer_codes[owned[k]][0] ? "RELEASED" : "MISS",
               t_ans - t_hs, u_fabric.answers_between(2, t_hs + 1, t_ans));
      // the CPU line's write-back is the first memory write of the line
      if (k % 2 == 0) begin
        if (!u_fabric.mem_w_times.exists(owned[k]) || u_fabric.mem_w_times[owned[k]].size() == 0)
          fail($sformatf("owned line %h: the CPU line was not written back", owned[k]));
        $display("  CPU line written back at %0d, answer %0d cycles after that data handshake",
                 u_fabric.mem_w_times[owned[k]][0], t_ans - u_fabric.mem_w_times[owned[k]][0]);
      end
    end
    if (lost > 0) fail($sformatf("%0d stream snoops were not sent or not answered", lost));
    if (released_fresh > 0)
      fail($sformatf("%0d snoops to lines the bridge never held answered RELEASED", released_fresh));
    if (u_fabric.isnp_released - rel0 != ISNP_OWNED)
      fail($sformatf("%0d of %0d inbound snoops to owned lines answered RELEASED",
                     u_fabric.isnp_released - rel0, ISNP_OWNED));
    for (int k = 0; k < ISNP_OWNED; k++) u_fabric.agent_op((k + 3) % 8, owned[k], OP_LOAD);
    bound_report();
    pass();
  endtask
