  // yields of writes that skipped their snoop

  // the request of port p to line x accepted last: its acceptance and response cycles, -1 while
  // it is open
  function automatic void request_times(int p, bit write, longint x, output longint t_accept,
                                        output longint t_done);
    t_accept = -1;
    t_done = -1;
    for (int r = cb_req.size() - 1; r >= 0; r--)
      if (cb_req[r].port == p && cb_req[r].write == write && cb_req[r].addr >> 6 == x) begin
        t_accept = cb_req[r].t_accept;
        t_done = cb_req[r].t_done;
        return;
      end
  endfunction

  function automatic longint first_mem_write(longint x);
    if (!u_fabric.mem_w_times.exists(x) || u_fabric.mem_w_times[x].size() == 0) return -1;
    return u_fabric.mem_w_times[x][0];
  endfunction

  // port 0's head waits for a quarantine in slice 0 while its next three writes skip their snoops
  // and are owned at once: two with NS set in the window that honours NS, one in the non-snooped
  // window. a read of another port, its ordering point passed, waits for each line. every write
  // must yield once its read has waited YIELD_LIMIT cycles and, holding nothing, pass no hold, so
  // the coherent reads issue SR. the SR of the second line is never answered, so its read fails
  // and its write waits for the quarantine
  task automatic t_h2_nonsnooped_yield();
    localparam int LINES = 3;
    longint head = slice_line(coh_line(22000), 0, 0);
    longint x[LINES];
    int readers[LINES] = '{1, 3, 1};
    bit coherent[LINES] = '{1'b1, 1'b1, 1'b0};
    bit faulted[LINES] = '{1'b0, 1'b1, 1'b0};
    int ns_user = user_of(0, 0, 0, 1, 0);
    longint h0;
    longint r0[NPORT];
    int bad = 0;
    set_timeout(64);
    x[0] = slice_line((NSH_BASE >> 6) + 400, 1, 0);
    x[1] = slice_line((NSH_BASE >> 6) + 400, 2, 0);
    x[2] = slice_line((NS_BASE >> 6) + 400, 3, 0);
    for (int p = 0; p < NPORT; p++) r0[p] = r_errors(p);

    // the head waits for a read of port 2 whose SR is never answered
    h0 = snoops_of(head);
    u_fabric.inject(F_MISSING, head, 0, 1);
    dev(2, mkreq(0, 1, head * 64, 0, 6, 1));
    wait_snoop(head, h0, "the read's SR");
    partial_write(0, 1, head);
    for (int k = 0; k < LINES; k++) partial_write(0, 2 + k, x[k], coherent[k] ? ns_user : 0);
    repeat (60) @(posedge clk);

    // passed reads of the three lines
    for (int k = 0; k < LINES; k++) begin
      if (faulted[k]) u_fabric.inject(F_MISSING, x[k], 0, 1);
      dev(readers[k], mkreq(0, 4 + k, x[k] * 64, 0, 6, 1));
    end
    wait_quiet();

    for (int k = 0; k < LINES; k++) begin
      longint t_ar, t_r, t_aw, t_b;
      longint t_mw = first_mem_write(x[k]);
      longint sr = u_fabric.snoop_times.exists(x[k]) && u_fabric.snoop_times[x[k]].size() > 0 ?
                   u_fabric.snoop_times[x[k]][0] : -1;
      int left = u_fabric.drop_faults(x[k]);
      request_times(readers[k], 1'b0, x[k], t_ar, t_r);
      request_times(0, 1'b1, x[k], t_aw, t_b);
      $display("line %h (slice %0d): read of port %0d at %0d answered at %0d, %0d outbound snoops of which %0d SR, first at %0d, write accepted at %0d, in memory at %0d, B at %0d",
               x[k], m_slice_of(x[k]), readers[k], t_ar, t_r, snoops_of(x[k]), srs_of(x[k]), sr,
               t_aw, t_mw, t_b);

      // the write yields, so the read is answered before the write reaches memory
      if (t_r < 0 || t_mw < 0 || t_r >= t_mw) begin
        $display("line %h: the read was not answered before the write reached memory", x[k]);
        bad++;
      end
      if (t_r >= 0 && t_r - t_ar < YIELD_LIMIT) begin
        $display("line %h: the read was answered %0d cycles after its AR, before it had waited YIELD_LIMIT",
                 x[k], t_r - t_ar);
        bad++;
      end

      // the write holds nothing, so a coherent read snoops, and nothing else does
      if (snoops_of(x[k]) != (coherent[k] ? 1 : 0) || srs_of(x[k]) != snoops_of(x[k])) begin
        $display("line %h: expected %0d outbound snoops, the read's SR", x[k], coherent[k] ? 1 : 0);
        bad++;
      end
      if (m_line_writes(x[k]) != 1) begin
        $display("line %h: %0d memory writes, expected the write's one", x[k], m_line_writes(x[k]));
        bad++;
      end
      if (left > 0) bad++;

      // the write waits for the quarantine of the read's SR
      if (faulted[k] && sr >= 0 && t_mw >= 0 && t_mw < sr + RESPONSE_BOUND) begin
        $display("line %h: the write reached memory %0d cycles after the SR, inside its quarantine",
                 x[k], t_mw - sr);
        bad++;
      end
    end

    // one failed read, the one whose SR timed out
    for (int p = 0; p < NPORT; p++) begin
      longint want = 0;
      for (int k = 0; k < LINES; k++) if (faulted[k] && readers[k] == p) want++;
      if (p == 2) want++;
      if (r_errors(p) - r0[p] != want) begin
        $display("port %0d: %0d R beats with an error, expected %0d", p, r_errors(p) - r0[p], want);
        bad++;
      end
    end
    $display("longest request %0d cycles, the timeout plus 2,000 %0d", longest_request(),
             u_fabric.timeout_cycles + 2000);
    fab_check();
    if (bad > 0) fail($sformatf("%0d checks of the yielded lines failed, see above", bad));
    for (int k = 0; k < LINES; k++) begin
      if (!m_mem_current(x[k])) fail($sformatf("line %h: memory differs from the line's value", x[k]));
      u_fabric.agent_op(6, x[k], OP_LOAD);
    end
    u_fabric.agent_op(7, head, OP_LOAD);
    pass();
  endtask
