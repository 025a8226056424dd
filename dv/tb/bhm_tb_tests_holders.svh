  // inbound snoops to lines held by failed, non-snooped and quarantined requests, and CLEAN on the
  // SI of ports in the RO modes

  localparam longint RESPONSE_BOUND = 1024;

  function automatic longint last_snoop(longint x);
    return u_fabric.snoop_times[x][u_fabric.snoop_times[x].size() - 1];
  endfunction

  function automatic int answers_of(longint x);
    return u_fabric.answer_times.exists(x) ? u_fabric.answer_times[x].size() : 0;
  endfunction

  function automatic longint last_mem_write(longint x);
    if (!u_fabric.mem_w_times.exists(x) || u_fabric.mem_w_times[x].size() == 0) return -1;
    return u_fabric.mem_w_times[x][u_fabric.mem_w_times[x].size() - 1];
  endfunction

  // a memory AW of the line whose W has not been taken yet
  function automatic bit mem_aw_waiting(int s, longint x);
    foreach (u_fabric.mw_line_q[s][i]) if (u_fabric.mw_line_q[s][i] == x) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_until(longint t);
    while (cycle < t) @(posedge clk);
  endtask

  // the last inbound snoop of x must be new since a0 answers and answered MISS, and not before
  // t_min when its handshake came before t_min; returns its handshake and answer cycles
  task automatic check_inbound(longint x, int a0, string what, longint t_min, output longint t_hs,
                               output longint t_ans);
    int n = answers_of(x);
    int resp;
    if (n == a0) fail($sformatf("line %h (%s): no inbound snoop was answered", x, what));
    t_hs = u_fabric.isnp_times[x][n - 1];
    t_ans = u_fabric.answer_times[x][n - 1];
    resp = u_fabric.answer_codes[x][n - 1];
    $display("line %h (%s): inbound handshake at %0d, answered %s at %0d", x, what, t_hs,
             resp ? "RELEASED" : "MISS", t_ans);
    if (resp != 0)
      fail($sformatf("line %h (%s): inbound snoop answered RELEASED, but no write owned the line",
                     x, what));
    if (t_hs < t_min && t_ans < t_min)
      fail($sformatf("line %h (%s): inbound snoop answered at cycle %0d, before cycle %0d", x, what,
                     t_ans, t_min));
  endtask

  // CLEAN on SRI and SI, with an agent load or store whose inbound snoop reaches the slice at each
  // offset from 6 cycles before to 12 cycles after the CLEAN; then a missing answer, with the
  // inbound snoops sent from 8 cycles before to 28 cycles after the response bound has passed
  task automatic t_inbound_failed_write();
    int offsets[10] = '{-8, -2, 0, 2, 4, 8, 12, 16, 20, 28};
    int lat = u_fabric.snp_latency;
    int n = 0;
    longint t_hs, t_ans;

    // failed at the answer
    for (int d = -6; d <= 12; d++)
      for (int c = 0; c < 4; c++) begin
        longint x = coh_line(24000 + 4 * n);
        int kind = 1 + c % 2;
        bit inv = c >= 2;
        int p = n % 4;
        longint n0 = snoops_of(x);
        longint w0 = m_line_writes(x);
        longint f0 = u_fabric.fault_count[F_CLEAN_INV];
        int a0 = answers_of(x);
        longint t_clean;
        u_fabric.inject(F_CLEAN_INV, x, 0, 1 << kind);
        if (kind == 1) partial_write(p, 1, x);
        else dev(p, mkreq(1, 1, x * 64, 0, 6, 1));
        wait_snoop(x, n0, "the write's snoop");
        t_clean = last_snoop(x) + lat;
        wait_until(t_clean + d);
        u_fabric.agent_op(n % 8, x, inv ? OP_STORE : OP_LOAD);
        check_inbound(x, a0, $sformatf("CLEAN on %s, inbound %s sent at %0d", kind == 1 ? "SRI" : "SI",
                                       inv ? "INVALIDATE" : "READ", d), t_clean, t_hs, t_ans);
        wait_quiet();
        if (u_fabric.fault_count[F_CLEAN_INV] != f0 + 1)
          fail($sformatf("line %h: the CLEAN was not applied to the write's snoop", x));
        if (m_line_writes(x) != w0)
          fail($sformatf("line %h: written to memory after CLEAN on its snoop", x));
        n++;
      end

    // failed at the timeout, snooped around the end of the quarantine
    set_timeout(64);
    for (int wave = 0; wave < 2; wave++) begin
      longint xs[10];
      longint ts[10];
      longint w0s[10];
      int a0s[10];
      for (int i = 0; i < 10; i++) begin
        xs[i] = coh_line(25000 + 8 * (10 * wave + i));
        w0s[i] = m_line_writes(xs[i]);
        a0s[i] = answers_of(xs[i]);
        u_fabric.inject(F_MISSING, xs[i], 0, i % 2 == 0 ? 2 : 4);
      end
      for (int i = 0; i < 10; i++) begin
        automatic int ii = i;
        fork
          begin
            automatic longint n0 = snoops_of(xs[ii]);
            if (ii % 2 == 0) partial_write(ii % 4, 1 + ii / 4, xs[ii]);
            else dev(ii % 4, mkreq(1, 1 + ii / 4, xs[ii] * 64, 0, 6, 1));
            wait_snoop(xs[ii], n0, "the write's snoop");
            ts[ii] = last_snoop(xs[ii]);
            wait_until(ts[ii] + RESPONSE_BOUND + offsets[ii]);
            u_fabric.agent_op(ii % 8, xs[ii], wave == 1 ? OP_STORE : OP_LOAD);
          end
        join_none
        repeat (3) @(posedge clk);
      end
      wait fork;
      for (int i = 0; i < 10; i++)
        check_inbound(xs[i], a0s[i], $sformatf("%s timed out, inbound %s sent %0d cycles from the response bound",
                                              i % 2 == 0 ? "SRI" : "SI",
                                              wave == 1 ? "INVALIDATE" : "READ", offsets[i]),
                      ts[i] + RESPONSE_BOUND, t_hs, t_ans);
      wait_quiet();
      for (int i = 0; i < 10; i++)
        if (m_line_writes(xs[i]) != w0s[i])
          fail($sformatf("line %h: written to memory after its snoop timed out", xs[i]));
    end

    fab_check();
    bound_report();
    for (int i = 0; i < n; i++) u_fabric.agent_op(i % 8, coh_line(24000 + 4 * i), OP_LOAD);
    for (int i = 0; i < 20; i++) u_fabric.agent_op(i % 8, coh_line(25000 + 8 * i), OP_LOAD);
    pass();
  endtask

  // a write that holds a CPU line and must write it back after it failed or was aborted, with the
  // home node holding that write-back while an agent load or store reaches the line: an aborted
  // burst whose first line was answered MODIFIED, and a late MODIFIED inside the quarantine of a
  // timed-out write whose refresh is held past the quarantine's end
  task automatic t_inbound_failed_writeback();
    longint t_hs, t_ans, t_wb;

    // aborted, one line per slice
    for (int k = 0; k < 4; k++) begin
      longint y = slice_line(coh_line(26000), k, 0);
      int p = (k + 1) % 4;
      bit inv = k % 2;
      longint n0, w0, w1;
      int a0;
      longint t0;
      req_t r;
      for (int j = 1; y % 64 == 63; j++) y = slice_line(coh_line(26000), k, j);
      u_fabric.agent_op((k + 4) % 8, y, OP_STORE);
      n0 = snoops_of(y);
      w0 = m_line_writes(y);
      w1 = m_line_writes(y + 1);
      a0 = answers_of(y);
      mem_hold(k, 1'b1, y);
      w_stop(p, w_beats(p) + 1);
      r = mkreq(1, 5, y * 64, 1, 6, 1);
      r.bad_last = 2;
      dev(p, r);
      wait_snoop(y, n0, "the SI of the burst's first line");
      wait_until(last_snoop(y) + u_fabric.snp_latency + 20);
      // the last beat comes without WLAST, so the burst is aborted with the CPU line held
      w_stop(p, -1);
      t0 = cycle;
      while (!mem_aw_waiting(k, y)) begin
        @(posedge clk);
        if (cycle - t0 > 1000) fail($sformatf("line %h: no write-back of the CPU line after the abort", y));
      end
      fork
        u_fabric.agent_op(k % 8, y, inv ? OP_STORE : OP_LOAD);
        begin
          repeat (150) @(posedge clk);
          mem_hold(k, 1'b0, y);
        end
      join
      wait_quiet();
      t_wb = last_mem_write(y);
      check_inbound(y, a0, $sformatf("aborted with a CPU line, inbound %s",
                                     inv ? "INVALIDATE" : "READ"), t_wb, t_hs, t_ans);
      if (t_hs >= t_wb)
        fail($sformatf("line %h: the inbound snoop came after the write-back, not during it", y));
      check_record(3, p, 5, y * 64);
      if (m_line_writes(y) != w0 + 1)
        fail($sformatf("line %h: %0d memory writes after the abort, expected the CPU line once", y,
                       m_line_writes(y) - w0));
      if (m_line_writes(y + 1) != w1) fail($sformatf("line %h of the aborted burst was written", y + 1));
      // after an INVALIDATE the storing agent holds a newer line, so memory is compared after a load
      if (!inv && !m_mem_current(y)) fail($sformatf("line %h: memory lacks the CPU line", y));
    end

    // late MODIFIED in the quarantine, its refresh held past the quarantine's end
    set_timeout(64);
    for (int k = 0; k < 4; k++) begin
      longint x = slice_line(coh_line(26200), k, 0);
      int p = k;
      int kind = k < 2 ? 1 : 2;
      bit inv = k % 2;
      longint n0, w0, t_s;
      int a0;
      u_fabric.agent_op((k + 4) % 8, x, OP_STORE);
      n0 = snoops_of(x);
      w0 = m_line_writes(x);
      a0 = answers_of(x);
      u_fabric.inject(F_LATE, x, 1000, 1 << kind);
      mem_hold(k, 1'b1, x);
      if (kind == 1) partial_write(p, 1, x);
      else dev(p, mkreq(1, 1, x * 64, 0, 6, 1));
      wait_snoop(x, n0, "the write's snoop");
      t_s = last_snoop(x);
      wait_until(t_s + RESPONSE_BOUND + 40);
      fork
        u_fabric.agent_op(k % 8, x, inv ? OP_STORE : OP_LOAD);
        begin
          repeat (150) @(posedge clk);
          mem_hold(k, 1'b0, x);
        end
      join
      wait_quiet();
      t_wb = last_mem_write(x);
      check_inbound(x, a0, $sformatf("%s late MODIFIED in quarantine, inbound %s",
                                     kind == 1 ? "SRI" : "SI", inv ? "INVALIDATE" : "READ"),
                    t_wb > t_s + RESPONSE_BOUND ? t_wb : t_s + RESPONSE_BOUND, t_hs, t_ans);
      if (t_hs >= t_wb)
        fail($sformatf("line %h: the inbound snoop came after the refresh, not during it", x));
      if (m_line_writes(x) != w0 + 1)
        fail($sformatf("line %h: %0d memory writes after a late MODIFIED, expected one refresh", x,
                       m_line_writes(x) - w0));
      if (!inv && !m_mem_current(x)) fail($sformatf("line %h: memory lacks the CPU line", x));
    end

    fab_check();
    bound_report();
    for (int k = 0; k < 4; k++) begin
      u_fabric.agent_op(k, slice_line(coh_line(26000), k, 0), OP_LOAD);
      u_fabric.agent_op(k + 4, slice_line(coh_line(26200), k, 0), OP_LOAD);
    end
    pass();
  endtask

  // port 0's commit head waits 480 cycles for its SRI answer in slice 0, while its next write, with
  // NS set in a window that honours it, owns a line of another slice without a snoop. agent loads
  // and stores of that line find the write before its commit and are answered MISS
  task automatic t_inbound_nonsnooped_write();
    for (int k = 0; k < 4; k++) begin
      longint head = slice_line(coh_line(27000), 0, k);
      longint x = slice_line((NSH_BASE >> 6) + 300, 1 + k % 3, k);
      longint n0, w0, h0, t_head, t_wb;
      longint t_hs[2], t_ans[2];
      int a0;
      int agent = (2 * k) % 8;

      // a snooped write first, so that an agent access of the line needs an inbound snoop
      partial_write(1, 1, x);
      wait_quiet();
      n0 = snoops_of(x);
      w0 = m_line_writes(x);
      h0 = snoops_of(head);

      u_fabric.slow_line = head;
      u_fabric.slow_latency = 480;
      partial_write(0, 0, head);
      partial_write(0, 1, x, user_of(0, 0, 0, 1, 0));
      wait_snoop(head, h0, "the head's SRI");
      t_head = last_snoop(head) + 480;
      repeat (80) @(posedge clk);

      t_hs[0] = -1;
      if (k % 2 == 0) begin
        a0 = answers_of(x);
        u_fabric.agent_op(agent, x, OP_LOAD);
        check_inbound(x, a0, "non-snooped write owned, inbound READ", -1, t_hs[0], t_ans[0]);
        u_fabric.agent_op(agent, x, OP_EVICT);
      end
      a0 = answers_of(x);
      u_fabric.agent_op(agent + 1, x, OP_STORE);
      check_inbound(x, a0, "non-snooped write owned, inbound INVALIDATE", -1, t_hs[1], t_ans[1]);
      // the agent gives its copy up before the write reaches memory
      u_fabric.agent_op(agent + 1, x, OP_EVICT);
      if (cycle >= t_head)
        fail($sformatf("line %h: the inbound snoops ended after the head's answer at cycle %0d", x,
                       t_head));
      wait_quiet();
      u_fabric.slow_line = -1;

      t_wb = last_mem_write(x);
      $display("line %h: non-snooped write reached memory at cycle %0d, head answered at %0d", x,
               t_wb, t_head);
      if (snoops_of(x) != n0) fail($sformatf("line %h: the non-snooped write issued a snoop", x));
      if (m_line_writes(x) != w0 + 1)
        fail($sformatf("line %h: %0d memory writes, expected the non-snooped write once", x,
                       m_line_writes(x) - w0));
      if (t_wb <= t_ans[1] || (t_hs[0] >= 0 && t_wb <= t_ans[0]))
        fail($sformatf("line %h: the non-snooped write reached memory at cycle %0d, before an inbound answer",
                       x, t_wb));
      if (!m_mem_current(x)) fail($sformatf("line %h: memory differs from the line's value", x));
    end
    bound_report();
    pass();
  endtask

  // an inbound READ reaches a read and a write in quarantine after a snoop that is never answered
  // (timeout 64), at 100, 500 and 1,000 cycles after the snoop. a completed write of the line comes
  // first, so that an agent load needs the inbound snoop
  task automatic t_inbound_quarantine_read();
    int delays[3] = '{100, 500, 1000};
    int n = 0;
    longint t_hs, t_ans;
    set_timeout(64);
    for (int w = 0; w < 2; w++)
      for (int d = 0; d < 3; d++) begin
        longint x = coh_line(28000 + 8 * n);
        int p = n % 4;
        longint q0, w0, n0, t_s;
        int a0;
        partial_write((p + 1) % 4, 3, x);
        wait_quiet();
        q0 = u_fabric.isnp_quarantined;
        w0 = m_line_writes(x);
        n0 = snoops_of(x);
        a0 = answers_of(x);
        u_fabric.inject(F_MISSING, x, 0, w == 0 ? 1 : 2);
        if (w == 0) dev(p, mkreq(0, 1, x * 64, 0, 6, 1));
        else partial_write(p, 1, x);
        wait_snoop(x, n0, w == 0 ? "the read's SR" : "the write's SRI");
        t_s = last_snoop(x);
        wait_until(t_s + delays[d]);
        u_fabric.agent_op((n + 1) % 8, x, OP_LOAD);
        check_inbound(x, a0, $sformatf("%s in quarantine, inbound READ %0d cycles after the snoop",
                                       w == 0 ? "read" : "write", delays[d]),
                      t_s + RESPONSE_BOUND, t_hs, t_ans);
        if (u_fabric.isnp_quarantined == q0)
          fail($sformatf("line %h: the inbound snoop did not meet the quarantine", x));
        wait_quiet();
        if (m_line_writes(x) != w0)
          fail($sformatf("line %h: written to memory after its snoop timed out", x));
        n++;
      end
    fab_check();
    bound_report();
    for (int i = 0; i < n; i++) u_fabric.agent_op(i % 8, coh_line(28000 + 8 * i), OP_LOAD);
    pass();
  endtask

  // CLEAN on the SI of full-line writes of ports in the RO modes, at the commit head and behind a
  // stalled head, with and without RO set. the line fails and is not written, and the next write
  // of the line snoops again and lands
  task automatic t_ro_si_clean();
    set_modes(0, 1, 0, 2);
    for (int k = 0; k < 8; k++) begin
      longint head = slice_line(coh_line(29000), 0, k);
      longint x = slice_line(coh_line(29100), 1 + k % 3, k);
      int p = k < 6 ? 1 : 3;
      bit ro = k % 2;
      bit behind = k % 4 >= 2;
      longint n0 = snoops_of(x);
      longint w0 = m_line_writes(x);
      longint f0 = u_fabric.fault_count[F_CLEAN_INV];
      u_fabric.agent_op(k % 8, x, OP_LOAD);
      u_fabric.inject(F_CLEAN_INV, x, 0, 4);
      if (behind) begin
        u_fabric.slow_line = head;
        u_fabric.slow_latency = 300;
        partial_write(p, 0, head);
      end
      dev(p, mkreq(1, 1, x * 64, 0, 6, 1, user_of(p, ro, 0, 0, 0)));
      wait_quiet();
      u_fabric.slow_line = -1;
      if (u_fabric.fault_count[F_CLEAN_INV] != f0 + 1)
        fail($sformatf("line %h: the CLEAN was not applied to the write's SI", x));
      if (m_line_writes(x) != w0)
        fail($sformatf("line %h: written to memory after CLEAN on its SI", x));
      dev(p, mkreq(1, 2, x * 64, 0, 6, 1, user_of(p, ro, 0, 0, 0)));
      wait_quiet();
      $display("port %0d (%s), RO %0d, %s: line %h, %0d outbound snoops for the two writes", p,
               p == 1 ? "RO mode" : "RO_IDO mode", ro, behind ? "behind a stalled head" : "at the head",
               x, snoops_of(x) - n0);
      if (snoops_of(x) - n0 != 2)
        fail($sformatf("line %h: %0d outbound snoops, expected 2 because the failed write held no line",
                       x, snoops_of(x) - n0));
      if (m_line_writes(x) != w0 + 1)
        fail($sformatf("line %h: %0d memory writes, expected the second write once", x,
                       m_line_writes(x) - w0));
      u_fabric.agent_op((k + 1) % 8, x, OP_LOAD);
    end
    fab_check();
    bound_report();
    pass();
  endtask
