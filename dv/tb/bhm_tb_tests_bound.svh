  // requests held near the completion bound

  function automatic longint bound_line(int n);
    return (COH_BASE >> 6) + 64'h1_0000 + n;
  endfunction

  task automatic wait_sent(int p);
    while (queued(p) > 0) @(posedge clk);
  endtask

  task automatic wait_snoops(longint line, int count, longint t0, string what);
    while (!u_fabric.snoop_times.exists(line) || u_fabric.snoop_times[line].size() <= count) begin
      @(posedge clk);
      if (cycle - t0 > req_limit)
        fail($sformatf("%s: no snoop of line %h within %0d cycles", what, line, req_limit));
    end
  endtask

  task automatic wait_r_beats(int p, longint count, longint t0, string what);
    while (r_beats(p) < count) begin
      @(posedge clk);
      if (cycle - t0 > req_limit) fail($sformatf("%s: not returned within %0d cycles", what, req_limit));
    end
  endtask

  // an IDO read of class 1 on port 0 (RO_IDO) while whole 4 KB write bursts of class 2 stream
  // through the port. hold 0 keeps it behind two older reads of its AXI ID to the slow line, hold 1
  // makes its own line the slow line behind a read of port 1, and hold 2 makes the older write of
  // its class the slow one, so that the port's write table fills behind that write and the tail
  // jumps by whole bursts when it is counted
  task automatic ido_hold(int round, int hold, bit class_write, bit stream_ro, int bursts,
                          int latency = 480);
    longint y = bound_line(64 * round);
    longint x = bound_line(64 * round + 8);
    longint z = bound_line(64 * round + 16);
    longint page = (bound_line(4096 + 1024 * round) * 64) & ~longint'(12'hfff);
    int id = 16 + round;
    int ido_user = user_of(1, 0, 1, 0, 0);
    int stream_user = user_of(2, stream_ro, !stream_ro, 0, 0);
    longint r0 = r_beats(0);
    longint b0 = b_done(0);
    longint aw0;
    longint t_ar;
    longint lines_done;
    longint lines_sent;
    int ahead = 0;
    bit [63:0] st[$];
    u_fabric.slow_line = hold == 2 ? z : y;
    u_fabric.slow_latency = latency;
    u_fabric.agent_op(round % 8, x, OP_STORE);

    // an older write of the read's class, still snooping at the AR except with hold 1
    if (class_write) begin
      automatic longint w_line = hold == 2 ? z : x;
      automatic longint t_w = cycle;
      st.push_back(64'h0000_00ff_ff00_0000);
      dev_strobed(0, mkreq(1, 3, w_line * 64, 0, 6, 1, ido_user), st);
      wait_sent(0);
      // the write line reaches the slice after its W beats, so reads of its line sent at once
      // arrive first and are elected ahead of it, and reads that arrive while it holds the line
      // take it by handover without an SR. send port 1's read once the write has completed
      if (hold == 1)
        while (b_done(0) == b0) begin
          @(posedge clk);
          if (cycle - t_w > req_limit)
            fail($sformatf("round %0d: class write of line %h not answered within %0d cycles", round,
                           w_line, req_limit));
        end
    end

    if (hold == 0) begin
      dev(0, mkreq(0, id, y * 64, 0, 6, 1));
      dev(0, mkreq(0, id, y * 64, 0, 6, 1));
      ahead = 2;
    end else if (hold == 1) begin
      automatic int snoops = u_fabric.snoop_times.exists(x) ? u_fabric.snoop_times[x].size() : 0;
      dev(1, mkreq(0, 1, x * 64, 0, 6, 1));
      u_fabric.slow_line = x;
      // the IDO read reaches the slice behind port 1's SR
      if (class_write) wait_snoops(x, snoops, cycle, $sformatf("round %0d: read of port 1", round));
    end
    dev(0, mkreq(0, id, x * 64, 0, 6, 1, ido_user));
    wait_sent(0);
    t_ar = ar_cycle(0);
    aw0 = g_port[0].u_master.aw_count;

    // every tail advance is a whole 64-line burst
    for (int k = 0; k < bursts; k++)
      dev(0, mkreq(1, 4 + k % 4, page + 4096 * k, 63, 6, 1, stream_user));

    wait_r_beats(0, r0 + ahead + 1, t_ar, $sformatf("round %0d: IDO read of line %h", round, x));
    lines_done = 64 * (b_done(0) - b0 - (class_write ? 1 : 0));
    lines_sent = 64 * (g_port[0].u_master.aw_count - aw0);
    $display("round %0d: IDO read returned %0d cycles after its AR, %0d stream lines accepted and %0d answered by then",
             round, cycle - t_ar, lines_sent, lines_done);
    if (hold < 2 && lines_done <= 256)
      fail($sformatf("round %0d: only %0d stream lines completed while the read was held, the case needs more than 256",
                     round, lines_done));
    wait_quiet();
    u_fabric.slow_line = -1;
    u_fabric.agent_op((round + 1) % 8, x, OP_LOAD);
  endtask

  task automatic t_ido_tail_wrap();
    set_modes(2, 0, 0, 0);
    ido_hold(0, 0, 1'b1, 1'b1, 5);
    ido_hold(1, 0, 1'b0, 1'b0, 7);
    ido_hold(2, 0, 1'b1, 1'b0, 11);
    ido_hold(3, 1, 1'b1, 1'b1, 6);
    ido_hold(4, 1, 1'b0, 1'b1, 9);
    // the slow write's answer moves by a cycle a round, to vary its phase against the port
    for (int k = 0; k < 8; k++) ido_hold(5 + k, 2, 1'b1, k < 4, 6 + k % 2, 470 + k % 4);
    $display("longest read of port 0: %0d cycles from AR to first R beat (bound %0d)", rd_lat_max(0),
             req_limit);
    if (rd_lat_max(0) > req_limit)
      fail($sformatf("a read of port 0 took %0d cycles, beyond the completion bound", rd_lat_max(0)));
    pass();
  endtask

  // port 1 reads a line that port 0 owns with a write behind its commit head, the head's SI
  // answered late
  task automatic nonhead_owner(int round);
    longint h = bound_line(8192 + 16 * round);
    longint l = bound_line(8192 + 16 * round + 1 + round % 4);
    bit [63:0] st[$];
    longint r1 = r_beats(1);
    longint t_ar;
    u_fabric.slow_line = h;
    u_fabric.slow_latency = 490;
    if (round % 2 == 1) u_fabric.agent_op(round % 8, l, OP_STORE);
    st.push_back(64'h0f0f_0000_0000_f0f0);
    dev(0, mkreq(1, 1, h * 64, 0, 6, 1));
    if (round % 3 == 2) dev(0, mkreq(1, 2, l * 64, 0, 6, 1));
    else dev_strobed(0, mkreq(1, 2, l * 64, 0, 6, 1), st);
    // a second write of the line behind the first, not a head either
    if (round >= 4) dev_strobed(0, mkreq(1, 3, l * 64, 0, 6, 1), st);
    repeat (round % 2 == 0 ? 120 : 10) @(posedge clk);
    // port 1's own write of the line is its commit head, so port 0's write yields to it
    if (round >= 6) dev_strobed(1, mkreq(1, 4, l * 64, 0, 6, 1), st);
    dev(1, mkreq(0, 5, l * 64, 0, 6, 1));
    wait_sent(1);
    t_ar = ar_cycle(1);
    wait_r_beats(1, r1 + 1, t_ar, $sformatf("round %0d: read of line %h", round, l));
    $display("round %0d: read of port 1 returned %0d cycles after its AR", round, cycle - t_ar);
    wait_quiet();
    u_fabric.slow_line = -1;
    u_fabric.agent_op((round + 3) % 8, l, OP_LOAD);
  endtask

  task automatic t_bound_nonhead_owner();
    for (int k = 0; k < 8; k++) nonhead_owner(k);
    pass();
  endtask

  // four strict ports stream partial writes to two lines and read them back
  task automatic t_bound_two_lines();
    longint x[2];
    longint pushed[NPORT];
    longint base_b[NPORT];
    longint reads[NPORT];
    longint t_end;
    longint longest = 0;
    x[0] = bound_line(12288);
    x[1] = bound_line(12289);
    for (int p = 0; p < NPORT; p++) begin
      pushed[p] = 0;
      reads[p] = 0;
      base_b[p] = b_done(p);
    end
    t_end = cycle + 8000;
    while (cycle < t_end) begin
      for (int p = 0; p < NPORT; p++) begin
        if (pushed[p] - (b_done(p) - base_b[p]) < 4) begin
          dev(p, mkreq(1, int'(pushed[p] % 4), x[$urandom % 2] * 64, 0, 6, 1, user_of(p, 0, 0, 0, 0),
                       1'b1));
          pushed[p]++;
        end
        if (cycle % 200 == 50 * p && queued(p) == 0) begin
          dev(p, mkreq(0, 8 + int'(reads[p] % 4), x[(cycle / 200 + p) % 2] * 64, 0, 6, 1));
          reads[p]++;
        end
      end
      if (cycle % 700 == 0) begin
        automatic int agent = int'(cycle / 700) % 8;
        automatic longint line = x[(cycle / 700) % 2];
        fork
          u_fabric.agent_op(agent, line, OP_LOAD);
        join_none
      end
      @(posedge clk);
    end
    wait_quiet();
    for (int p = 0; p < NPORT; p++) begin
      $display("port %0d: %0d writes, %0d reads, longest request %0d cycles", p, pushed[p], reads[p],
               u_fabric.longest(p));
      if (u_fabric.longest(p) > longest) longest = u_fabric.longest(p);
      if (reads[p] < 10) fail($sformatf("port %0d issued too few reads during the write streams", p));
    end
    if (longest > req_limit)
      fail($sformatf("a request took %0d cycles, beyond the completion bound of %0d", longest,
                     req_limit));
    u_fabric.agent_op(0, x[0], OP_LOAD);
    u_fabric.agent_op(1, x[1], OP_LOAD);
    pass();
  endtask
