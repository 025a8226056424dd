  // requests that meet on one line

  function automatic void mem_read_latency(int latency);
    g_slice[0].u_mem.rd_latency = latency;
    g_slice[1].u_mem.rd_latency = latency;
    g_slice[2].u_mem.rd_latency = latency;
    g_slice[3].u_mem.rd_latency = latency;
  endfunction

  function automatic longint r_beats(int p);
    case (p)
      0: return g_port[0].u_master.r_beats;
      1: return g_port[1].u_master.r_beats;
      2: return g_port[2].u_master.r_beats;
      default: return g_port[3].u_master.r_beats;
    endcase
  endfunction

  function automatic longint snoops_of(longint line);
    return u_fabric.line_snoops.exists(line) ? u_fabric.line_snoops[line] : 0;
  endfunction

  // two ports stream ordered partial writes to one line while a third port reads it
  task automatic t_r2_read_election_starvation();
    longint x = coh_line(1000);
    longint pushed[2] = '{0, 0};
    longint base_b[2];
    longint t_end;
    int reads = 0;
    for (int p = 0; p < 2; p++) base_b[p] = b_done(p);
    t_end = cycle + 6000;
    while (cycle < t_end) begin
      // each writer keeps four writes in flight, so its own writes stay inside the bound
      for (int p = 0; p < 2; p++)
        if (pushed[p] - (b_done(p) - base_b[p]) < 4) begin
          dev(p, mkreq(1, int'(pushed[p] % 4), x * 64, 0, 6, 1, user_of(p, 0, 0, 0, 0), 1'b1));
          pushed[p]++;
        end
      if (cycle % 400 == 100 && queued(2) == 0) begin
        dev(2, mkreq(0, reads % 4, x * 64, 0, 6, 1));
        reads++;
      end
      @(posedge clk);
    end
    wait_quiet();
    $display("%0d and %0d writes streamed, %0d reads, longest read %0d cycles from AR to first R beat (bound %0d)",
             pushed[0], pushed[1], reads, rd_lat_max(2), req_limit);
    if (reads < 10) fail("too few reads were issued during the write streams");
    if (rd_lat_max(2) > req_limit)
      fail($sformatf("a read waited %0d cycles, beyond the completion bound of %0d", rd_lat_max(2),
                     req_limit));
    u_fabric.agent_op(0, x, OP_LOAD);
    pass();
  endtask

  // an inbound snoop waits on a write's SRI; the write is its port's head, so the release request
  // meets the commit, and new writes to the slice take the tracker as soon as it is freed
  task automatic t_p1_refusal_after_free();
    for (int k = 0; k < 12; k++) begin
      longint x = slice_line(coh_line(1100), 1, k);
      longint n0 = snoops_of(x);
      longint rel0 = u_fabric.isnp_released;
      longint t0;
      dev(0, mkreq(1, 1, x * 64, 0, 6, 1, 0, 1'b1));
      t0 = cycle;
      while (snoops_of(x) == n0) begin
        @(posedge clk);
        if (cycle - t0 > 200) fail("the write's SRI was not issued");
      end
      fork
        u_fabric.agent_op(1, x, OP_LOAD);
        begin
          repeat (36 + k) @(posedge clk);
          for (int i = 0; i < 8; i++)
            dev(1, mkreq(1, 2, slice_line(coh_line(1200), 1, 16 * k + i) * 64, 0, 6, 1));
        end
      join
      wait_quiet();
      if (u_fabric.isnp_released != rel0 + 1)
        fail($sformatf("line %h: inbound snoop behind the owning write answered MISS, expected RELEASED", x));
      u_fabric.agent_op(2, x, OP_STORE);
      for (int i = 0; i < 8; i++) u_fabric.agent_op(3, slice_line(coh_line(1200), 1, 16 * k + i), OP_LOAD);
    end
    pass();
  endtask

  // a second request reaches the CAM in the cycles around which the line's active read leaves it,
  // first at a MISS, then at the refresh handshake after a MODIFIED
  task automatic t_p3_cam_holder_leaves();
    for (int dirty = 0; dirty < 2; dirty++)
      for (int d = 30; d < 64; d += 2) begin
        longint x = coh_line(1400 + dirty * 64 + d);
        if (dirty) u_fabric.agent_op(d % 8, x, OP_STORE);
        dev(0, mkreq(0, 1, x * 64, 0, 6, 1));
        repeat (d) @(posedge clk);
        dev(1, mkreq((d / 2) % 2, 2, x * 64, 0, 6, 1, 0, 1'b1));
        wait_quiet();
      end
    pass();
  endtask

  // an inbound snoop to a line the fabric still records as owned by the bridge meets a new write
  // to that line in the CAM
  task automatic t_p4_inbound_behind_alloc();
    for (int d = 0; d < 16; d++) begin
      longint x = coh_line(1600 + d);
      dev(0, mkreq(1, 1, x * 64, 0, 6, 1, 0, 1'b1));
      wait_quiet();
      fork
        dev(1, mkreq(1, 2, x * 64, 0, 6, 1, 0, 1'b1));
        begin
          repeat (d) @(posedge clk);
          u_fabric.agent_op(2, x, d % 2 == 0 ? OP_LOAD : OP_STORE);
        end
      join
      wait_quiet();
      u_fabric.agent_op(3, x, OP_LOAD);
    end
    pass();
  endtask

  // a read whose ordering point has passed is fetched, and a write of another port takes the line
  // and completes before the read returns; then the same with the read's ordering point still
  // ahead behind a stalled write of its port, and with IDO, where that write is of another class
  task automatic read_then_write(longint x, int reader, req_t rd, int writer, bit expect_b_first);
    longint b0 = b_done(writer);
    longint r0 = r_beats(reader);
    longint t0;
    bit b_first;
    string order;
    dev(reader, rd);
    t0 = cycle;
    repeat (20) @(posedge clk);
    dev(writer, mkreq(1, 5, x * 64, 0, 6, 1, 0, 1'b1));
    while (r_beats(reader) == r0) begin
      @(posedge clk);
      if (cycle - t0 > req_limit) fail($sformatf("line %h: read not returned", x));
    end
    b_first = b_done(writer) != b0;
    order = b_first ? "completed before it" : "had not completed";
    $display("line %h: read returned %0d cycles after its AR, the other port's write %s", x,
             cycle - t0, order);
    if (expect_b_first && !b_first)
      fail($sformatf("line %h: the other port's write did not complete during the read's memory fetch", x));
    wait_quiet();
  endtask

  task automatic t_read_fetched_then_written();
    longint y = coh_line(1800);
    // ordering point passed at the AR: the read leaves the line at MISS
    mem_read_latency(600);
    for (int k = 0; k < 4; k++)
      read_then_write(coh_line(1810 + k), 2, mkreq(0, k, (coh_line(1810 + k)) * 64, 0, 6, 1), k % 2,
                      1'b1);
    // ordering point ahead: the read is fetched again and returns the write
    mem_read_latency(160);
    u_fabric.slow_line = y;
    u_fabric.slow_latency = 400;
    dev(2, mkreq(1, 7, y * 64, 0, 6, 1));
    read_then_write(coh_line(1820), 2, mkreq(0, 1, coh_line(1820) * 64, 0, 6, 1), 0, 1'b0);
    // IDO read of another class than the stalled write: its ordering point has passed
    set_modes(0, 0, 2, 0);
    mem_read_latency(600);
    u_fabric.slow_line = y + 1;
    dev(2, mkreq(1, 7, (y + 1) * 64, 0, 6, 1, user_of(1, 0, 0, 0, 0)));
    read_then_write(coh_line(1830), 2,
                    mkreq(0, 2, coh_line(1830) * 64, 0, 6, 1, user_of(2, 0, 1, 0, 0)), 1, 1'b1);
    mem_read_latency(160);
    pass();
  endtask

  // a read that has left its line is marked by an inbound INVALIDATE and rejoins the line, now idle
  // or with a waiter, when it is fetched again
  task automatic t_p5_refetch_rejoins_idle_line();
    mem_read_latency(500);
    for (int k = 0; k < 6; k++) begin
      longint x = coh_line(2000 + k);
      dev(0, mkreq(0, k % 4, x * 64, 0, 6, 1));
      repeat (90 + 40 * k) @(posedge clk);
      u_fabric.agent_op(1 + k % 4, x, OP_STORE);
      if (k % 2 == 1) dev(1, mkreq(k % 3 == 0, 1, x * 64, 0, 6, 1, 0, 1'b1));
      wait_quiet();
      u_fabric.agent_op(6, x, OP_LOAD);
    end
    mem_read_latency(160);
    pass();
  endtask
