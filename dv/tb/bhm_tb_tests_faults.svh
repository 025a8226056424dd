  // fabric fault tests

  // the request watchdog follows the completion bound of the programmed timeout, and +req_limit
  // lifts it for diagnosis only
  task automatic set_timeout(int cycles);
    reg_write(m_reg("TIMEOUT", 0), cycles);
    u_fabric.timeout_cycles = cycles;
    if (!$test$plusargs("req_limit") && longint'(cycles) + 2000 < req_limit)
      req_limit = longint'(cycles) + 2000;
    $display("snoop timeout %0d cycles, completion bound %0d cycles", cycles, req_limit);
  endtask

  task automatic wait_fabric();
    longint t0 = cycle;
    while (u_fabric.faults_pending()) begin
      @(posedge clk);
      if (cycle - t0 > 4000) begin
        for (int s = 0; s < NSLICE; s++)
          if (u_fabric.force_q[s].size() > 0)
            fail($sformatf("slice %0d: %0d directed faults were never applied", s,
                           u_fabric.force_q[s].size()));
        fail("fabric answers still pending after 4,000 cycles");
      end
    end
  endtask

  // every record in the queue goes to the model
  task automatic fab_drain();
    int info, lo, hi;
    forever begin
      reg_read(m_reg("ERR_LOG_INFO", 0), info);
      if (!info[31]) break;
      reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
      reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
      if (trace_records)
        $display("%0d record %h address %h", cycle, info, {hi[15:0], lo});
      u_fabric.record_seen(info, {16'h0, hi[15:0], lo});
      reg_write(m_reg("ERR_LOG_POP", 0), 1);
    end
  endtask

  // after the last late answer and refresh, the records and error counters against the model
  task automatic fab_check();
    int overflow;
    longint counts[5];
    int codes[5] = '{6, 7, 8, 12, 11};
    wait_fabric();
    repeat (300) @(posedge clk);
    fab_drain();
    reg_read(m_reg("ERR_LOG_OVERFLOW", 0), overflow);
    for (int c = 0; c < 5; c++) read_counter(32 + codes[c], counts[c]);
    if (overflow != 0) $display("record queue overflowed by %0d, records checked by count", overflow);
    u_fabric.records_final(overflow, counts);
    for (int k = 1; k < F_KINDS + 1; k++)
      if (u_fabric.fault_count[k] > 0)
        $display("fabric faults of kind %0d applied: %0d, %0d of them where several requests could have issued the snoop",
                 k, u_fabric.fault_count[k], u_fabric.fault_shared[k]);
    u_fabric.report();
  endtask

  bit trace_records = $test$plusargs("trace_records");
  // the slice declares a timeout at most this many cycles after T
  localparam int DECLARE_WINDOW = 256;
  // the fabric model's fault kind for answers in that window
  localparam int F_WINDOW = F_KINDS;

  function automatic longint r_errors(int p);
    case (p)
      0: return g_port[0].u_master.r_err;
      1: return g_port[1].u_master.r_err;
      2: return g_port[2].u_master.r_err;
      default: return g_port[3].u_master.r_err;
    endcase
  endfunction

  // a full-line write answered MODIFIED, then aborted by a WLAST missing from its last beat
  task automatic t_fab_dr1_abort();
    longint y;
    longint c0;
    longint aw0;
    int s;
    req_t r;
    for (int k = 0; k < 4; k++) begin
      y = slice_line(coh_line(1000 + 16 * k), k, 0);
      if ((y * 64) % 4096 > 4096 - 128) fail("test lines must not cross a page");
      s = m_slice_of(y);
      u_fabric.agent_op(3, y, OP_STORE);
      r = mkreq(1, 3, y * 64, 1, 6, 1);
      r.bad_last = 1'b1;
      g_port[1].u_master.w_gap = 100;
      aw0 = g_port[1].u_master.aw_count;
      c0 = u_fabric.cresp_count[2];
      dev(1, r);
      // no beat of the burst carries WLAST
      g_port[1].u_master.w_q[g_port[1].u_master.w_q.size() - 2].last = 1'b0;
      while (g_port[1].u_master.aw_count == aw0) @(posedge clk);
      // one beat completes the first line, which is snooped while the burst is still open
      @(negedge clk);
      g_port[1].u_master.w_gap = 0;
      @(negedge clk);
      g_port[1].u_master.w_gap = 100;
      while (u_fabric.cresp_count[2] == c0) @(posedge clk);
      repeat (u_fabric.snp_latency + 30) @(posedge clk);
      g_port[1].u_master.w_gap = 0;
      wait_quiet();
      check_record(3, 1, 3, y * 64);
      if (m_line_writes(y) != 1)
        fail($sformatf("aborted line %h: %0d memory writes, expected the CPU line once", y,
                       m_line_writes(y)));
      if (!m_mem_current(y)) fail($sformatf("aborted line %h: memory lacks the CPU line", y));
      if (m_line_writes(y + 1) != 0) fail("second line of the aborted burst was written");
      u_fabric.agent_op(4, y, OP_LOAD);
      $display("slice %0d: full line answered MODIFIED and aborted, CPU line written back", s);
    end
    fab_check();
    pass();
  endtask

  // duplicate MISS answers at varied delays while trackers are reused for CPU-dirty lines
  task automatic t_fab_dr6();
    int delays[8] = '{2, 9, 30, 70, 150, 300, 600, 900};
    bit [63:0] st[$];
    int n = 0;
    st.push_back(64'h0ff0_0000_ffff_00f0);
    for (int round = 0; round < 4; round++) begin
      // one at a time, so a freed tracker is taken again at once, then in groups
      for (int k = 0; k < 16; k++) begin
        longint x = slice_line(coh_line(2000 + round * 512), 0, k);
        if (k % 2 == 0) begin
          u_fabric.inject(F_DUPLICATE, x, delays[(k / 2 + round) % 8], 2);
        end else begin
          u_fabric.agent_op(k % 8, x, OP_STORE);
        end
        dev_strobed(round % 2 == 0 ? 0 : k % 4, mkreq(1, k % 4, x * 64, 0, 6, 1), st);
        n++;
        if (round < 2) wait_quiet();
        else if (k % 4 == 3) repeat (20) @(posedge clk);
      end
      wait_quiet();
      fab_drain();
    end
    wait_fabric();
    $display("duplicates sent %0d, of which %0d reached a tracker that had snooped again",
             u_fabric.fault_count[F_DUPLICATE], u_fabric.dup_after_reuse);
    if (u_fabric.dup_after_reuse == 0) fail("no duplicate reached a reused tracker");
    for (int round = 0; round < 4; round++)
      for (int k = 0; k < 16; k++)
        u_fabric.agent_op(k % 8, slice_line(coh_line(2000 + round * 512), 0, k), OP_LOAD);
    fab_check();
    pass();
  endtask

  // late answers after a timeout, inside the quarantine; the timeout comes from +timeout
  task automatic late_case(int kind, int resp, int delay, int port, longint x);
    int s = m_slice_of(x);
    longint e0 = r_errors(port);
    longint w0 = m_line_writes(x);
    bit [63:0] st[$];
    if (resp == 2) u_fabric.agent_op(port, x, OP_STORE);
    u_fabric.inject(F_LATE, x, delay, 1 << kind);
    st.push_back(64'h00ff_00ff_0000_ff00);
    case (kind)
      0: dev(port, mkreq(0, 1, x * 64, 0, 6, 1));
      1: dev_strobed(port, mkreq(1, 1, x * 64, 0, 6, 1), st);
      default: dev(port, mkreq(1, 1, x * 64, 0, 6, 1));
    endcase
    // a second request of another port waits for the quarantine and reads the CPU line
    repeat (u_fabric.timeout_cycles + 300) @(posedge clk);
    dev((port + 1) % 4, mkreq(0, 2, x * 64, 0, 6, 1));
    wait_quiet();
    wait_fabric();
    repeat (50) @(posedge clk);
    if (kind == 0 && r_errors(port) != e0 + 1)
      fail($sformatf("line %h: the timed-out read returned %0d error beats, expected 1", x,
                     r_errors(port) - e0));
    if (resp == 2 && m_line_writes(x) != w0 + 1)
      fail($sformatf("line %h: %0d memory writes after a late MODIFIED, expected one refresh", x,
                     m_line_writes(x) - w0));
    if (resp != 2 && m_line_writes(x) != w0)
      fail($sformatf("line %h: written after a late %0d answer", x, resp));
    u_fabric.agent_op((port + 2) % 8, x, OP_LOAD);
    $display("snoop type %0d, late answer %0d after %0d cycles at timeout %0d: line %h failed, %s",
             kind, resp, delay, u_fabric.timeout_cycles, x,
             resp == 2 ? "CPU line refreshed" : "answer dropped");
  endtask

  // answers that complete between T and T + 256 cycles after their snoop, where the slice may take
  // them or declare the timeout. the model accepts either outcome, with its record, for each
  task automatic t_fab_window(int timeout);
    int offsets[3] = '{1, 128, DECLARE_WINDOW - 7};
    int n = 0;
    bit [63:0] st[$];
    st.push_back(64'h0f0f_0000_ff00_00ff);
    for (int kind = 0; kind < 3; kind++)
      for (int resp = 0; resp < 3; resp += 2)
        for (int d = 0; d < 3; d++) begin
          longint x = coh_line(3400 + 8 * n);
          int port = n % 4;
          longint e0 = r_errors(port);
          longint w0 = m_line_writes(x);
          if (resp == 2) u_fabric.agent_op((port + 3) % 8, x, OP_STORE);
          u_fabric.inject(F_WINDOW, x, timeout + offsets[d], 1 << kind);
          case (kind)
            0: dev(port, mkreq(0, 1, x * 64, 0, 6, 1));
            1: dev_strobed(port, mkreq(1, 1, x * 64, 0, 6, 1), st);
            default: dev(port, mkreq(1, 1, x * 64, 0, 6, 1));
          endcase
          // a request of another port behind it
          repeat (timeout / 2) @(posedge clk);
          dev((port + 1) % 4, mkreq(kind == 0, 2, x * 64, 0, 6, 1));
          wait_quiet();
          wait_fabric();
          repeat (50) @(posedge clk);
          u_fabric.agent_op((port + 2) % 8, x, OP_LOAD);
          $display("snoop type %0d, answer %0d at T + %0d: %0d read error beats, %0d memory writes",
                   kind, resp, offsets[d], r_errors(port) - e0, m_line_writes(x) - w0);
          n++;
        end
    if (u_fabric.fault_count[F_WINDOW] != n)
      fail($sformatf("%0d of %0d window answers applied", u_fabric.fault_count[F_WINDOW], n));
    fab_check();
    pass();
  endtask

  task automatic t_fab_late();
    int timeout = 512;
    int delays[2];
    int n = 0;
    void'($value$plusargs("timeout=%d", timeout));
    set_timeout(timeout);
    if ($test$plusargs("window")) t_fab_window(timeout);
    delays = timeout <= 64 ? '{600, 1000} : '{800, 1000};
    for (int kind = 0; kind < 3; kind++)
      for (int d = 0; d < 2; d++) begin
        late_case(kind, 2, delays[d], n % 4, coh_line(3000 + 8 * n));
        n++;
      end
    late_case(1, 0, delays[0], 1, coh_line(3000 + 8 * n));
    n++;
    late_case(0, 0, delays[1], 2, coh_line(3000 + 8 * n));
    n++;
    // a read whose speculative memory read is still outstanding at the timeout
    for (int s = 0; s < NSLICE; s++) begin
      case (s)
        0: g_slice[0].u_mem.rd_latency = timeout + 400;
        1: g_slice[1].u_mem.rd_latency = timeout + 400;
        2: g_slice[2].u_mem.rd_latency = timeout + 400;
        default: g_slice[3].u_mem.rd_latency = timeout + 400;
      endcase
    end
    late_case(0, 2, delays[0], 3, coh_line(3000 + 8 * n));
    n++;
    for (int s = 0; s < NSLICE; s++) begin
      case (s)
        0: g_slice[0].u_mem.rd_latency = 160;
        1: g_slice[1].u_mem.rd_latency = 160;
        2: g_slice[2].u_mem.rd_latency = 160;
        default: g_slice[3].u_mem.rd_latency = 160;
      endcase
    end
    fab_check();
    pass();
  endtask

  // an error on a refresh write is logged once and never reaches the read
  function automatic void refresh_error_next(int s);
    case (s)
      0: g_slice[0].u_mem.wr_err_every = int'(g_slice[0].u_mem.writes) + 1;
      1: g_slice[1].u_mem.wr_err_every = int'(g_slice[1].u_mem.writes) + 1;
      2: g_slice[2].u_mem.wr_err_every = int'(g_slice[2].u_mem.writes) + 1;
      default: g_slice[3].u_mem.wr_err_every = int'(g_slice[3].u_mem.writes) + 1;
    endcase
  endfunction

  function automatic void refresh_error_off();
    g_slice[0].u_mem.wr_err_every = 0;
    g_slice[1].u_mem.wr_err_every = 0;
    g_slice[2].u_mem.wr_err_every = 0;
    g_slice[3].u_mem.wr_err_every = 0;
  endfunction

  task automatic t_fab_dr8();
    int info, lo, hi;
    int records;
    for (int k = 0; k < 4; k++) begin
      longint x = slice_line(coh_line(4000 + 16 * k), k, 0);
      longint e0 = r_errors(k);
      u_fabric.agent_op(k, x, OP_STORE);
      refresh_error_next(k);
      dev(k, mkreq(0, 5, x * 64, 0, 6, 1));
      wait_quiet();
      repeat (100) @(posedge clk);
      refresh_error_off();
      if (r_errors(k) != e0) fail($sformatf("line %h: read answered with an error", x));
      if (m_line_writes(x) != 1) fail($sformatf("line %h: %0d refresh writes", x, m_line_writes(x)));
      // exactly one record, REFRESH for the line
      records = 0;
      forever begin
        reg_read(m_reg("ERR_LOG_INFO", 0), info);
        if (!info[31]) break;
        reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
        reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
        records++;
        if (info[3:0] != 12) fail($sformatf("line %h: record %h, expected only REFRESH", x, info));
        u_fabric.record_seen(info, {16'h0, hi[15:0], lo});
        reg_write(m_reg("ERR_LOG_POP", 0), 1);
      end
      if (records != 1) fail($sformatf("line %h: %0d records, expected one", x, records));
      u_fabric.agent_op(k + 4, x, OP_LOAD);
      $display("slice %0d: refresh write error logged once, read answered OKAY", k);
    end
    fab_check();
    pass();
  endtask

  // one port's commit head waits on a missing response while the others stream
  task automatic t_fab_dr10();
    longint next_addr[NPORT];
    longint lines0[NPORT];
    longint head = coh_line(8192);
    longint t0, t_head, t_end;
    longint b0;
    real rate;
    u_fabric.inject(F_MISSING, head, 0, 4);
    for (int p = 0; p < NPORT; p++) next_addr[p] = COH_BASE + 64'h0200_0000 * (p + 1);
    next_addr[0] = head * 64;
    b0 = b_done(0);
    t0 = cycle;
    for (int p = 0; p < NPORT; p++) lines0[p] = w_lines(p);
    t_head = -1;
    while (t_head < 0 || cycle < t_head + 1500) begin
      for (int p = 0; p < NPORT; p++)
        if (queued(p) < 8) begin
          dev(p, mkreq(1, p, next_addr[p], 3, 6, 1, user_of(p, 0, 0, 0, 0)));
          next_addr[p] += 256;
        end
      @(posedge clk);
      if (t_head < 0 && b_done(0) > b0) begin
        t_head = cycle;
        $display("port 0 head answered at cycle %0d, %0d cycles after the stream began", cycle,
                 cycle - t0);
        for (int p = 0; p < NPORT; p++) begin
          rate = real'(w_lines(p) - lines0[p]) / real'(cycle - t0);
          $display("port %0d during the stall: %0d lines accepted, %.3f lines per cycle", p,
                   w_lines(p) - lines0[p], rate);
        end
      end
      if (cycle - t0 > 20000) fail("port 0 head never answered");
    end
    t_end = cycle;
    wait_quiet();
    for (int p = 0; p < NPORT; p++)
      $display("port %0d: %.3f lines per cycle over the run, longest request %0d cycles", p,
               real'(w_lines(p) - lines0[p]) / real'(t_end - t0), u_fabric.longest(p));
    fab_check();
    pass();
  endtask

  // inbound snoops from agents crossing the bridge's own snoops to the same line
  task automatic t_fab_r2_crossing();
    bit [63:0] st[$];
    longint head;
    st.push_back(64'h0000_ff00_ff00_00ff);
    for (int k = 0; k < 24; k++) begin
      longint x = coh_line(5000 + 4 * k);
      int kind = k % 3;
      if (k % 4 == 1) u_fabric.agent_op((k + 5) % 8, x, OP_STORE);
      fork
        case (kind)
          0: dev(k % 4, mkreq(0, 1, x * 64, 0, 6, 1));
          1: dev_strobed(k % 4, mkreq(1, 1, x * 64, 0, 6, 1), st);
          default: dev(k % 4, mkreq(1, 1, x * 64, 0, 6, 1));
        endcase
        begin
          repeat (2 * k) @(posedge clk);
          u_fabric.agent_op(k % 8, x, k % 2 == 0 ? OP_STORE : OP_LOAD);
        end
      join
      wait_quiet();
      u_fabric.agent_op((k + 3) % 8, x, OP_LOAD);
    end
    // the same behind a stalled commit head, so the line is owned and not committed
    head = coh_line(5200);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 300;
    dev(0, mkreq(1, 0, head * 64, 0, 6, 1));
    for (int k = 0; k < 12; k++) begin
      longint x = coh_line(5201 + k);
      automatic int kk = k;
      if (k % 2 == 0) dev_strobed(0, mkreq(1, 1, x * 64, 0, 6, 1), st);
      else dev(0, mkreq(1, 1, x * 64, 0, 6, 1));
      fork
        begin
          repeat (3 * kk + 2) @(posedge clk);
          u_fabric.agent_op(kk % 8, coh_line(5201 + kk), kk % 3 == 0 ? OP_LOAD : OP_STORE);
        end
      join_none
    end
    wait fork;
    wait_quiet();
    u_fabric.slow_line = -1;
    for (int k = 0; k < 13; k++) u_fabric.agent_op(k % 8, head + k, OP_LOAD);
    fab_check();
    pass();
  endtask

  // an agent writes a dirty line back around the bridge's snoop of it. with +race the home node
  // also accepts the write-back of a line answered MODIFIED between the snoop and its answer, the
  // latest acceptance that fabric rule 1 allows
  task automatic t_fab_r2_writeback();
    bit [63:0] st[$];
    bit race = $test$plusargs("race");
    if (race) u_fabric.wb_race_pct = 100;
    st.push_back(64'hf0f0_0000_0000_0f0f);
    for (int k = 0; k < 32; k++) begin
      longint x = coh_line(6000 + 4 * k);
      int agent = k % 8;
      u_fabric.agent_op(agent, x, OP_STORE);
      fork
        if (k % 2 == 0) dev_strobed(k % 4, mkreq(1, 1, x * 64, 0, 6, 1), st);
        else dev(k % 4, mkreq(1, 1, x * 64, 0, 6, 1));
        begin
          repeat (k * 2) @(posedge clk);
          u_fabric.agent_op(agent, x, OP_EVICT);
        end
      join
      wait_quiet();
      u_fabric.agent_op((agent + 1) % 8, x, OP_LOAD);
    end
    if (race) begin
      // reads as well, so that the refresh after an SR meets the accepted write-back
      for (int k = 0; k < 16; k++) begin
        longint x = coh_line(6200 + 4 * k);
        u_fabric.agent_op(k % 8, x, OP_STORE);
        dev(k % 4, mkreq(0, 2, x * 64, 0, 6, 1));
        wait_quiet();
        u_fabric.agent_op((k + 1) % 8, x, OP_STORE);
        u_fabric.agent_op((k + 2) % 8, x, OP_LOAD);
      end
      $display("write-backs accepted between a snoop and its MODIFIED answer: %0d",
               u_fabric.wb_race_count);
      if (u_fabric.wb_race_count == 0) fail("no write-back was accepted before its answer");
    end
    fab_check();
    pass();
  endtask

  // a speculative read and an agent write-back around the SR, with the SR handshake held back
  task automatic t_fab_r2_spec_read();
    u_fabric.osnp_stall = 70;
    for (int k = 0; k < 32; k++) begin
      longint x = coh_line(7000 + 4 * k);
      int agent = k % 8;
      u_fabric.agent_op(agent, x, OP_STORE);
      repeat (5) @(posedge clk);
      fork
        dev(k % 4, mkreq(0, 1, x * 64, 0, 6, 1));
        begin
          repeat (k) @(posedge clk);
          u_fabric.agent_op(agent, x, OP_EVICT);
        end
      join
      wait_quiet();
    end
    u_fabric.osnp_stall = 0;
    fab_check();
    pass();
  endtask

  // random traffic with the fault rates of the +fab_ plusargs. +pool narrows the lines, and
  // +timeout and +fatal set the snoop timeout and the poison policy
  task automatic t_fab_random();
    int per_port = 150;
    int pool_lines = 256;
    int timeout;
    longint shared = 0;
    void'($value$plusargs("requests=%d", per_port));
    void'($value$plusargs("pool=%d", pool_lines));
    if ($value$plusargs("timeout=%d", timeout)) set_timeout(timeout);
    if ($test$plusargs("fatal")) set_policy(1'b1);
    for (int i = 0; i < pool_lines; i++) u_fabric.pool.push_back(coh_line(i));
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    u_fabric.inject_every_kind();
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NPORT; p++) dev(p, rand_req(p, pool_lines, 32'hf_ffff));
      while (queued(0) > 6 || queued(1) > 6 || queued(2) > 6 || queued(3) > 6) @(posedge clk);
      if (n % 40 == 39) fab_drain();
    end
    wait_quiet(200000);
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    repeat (200) @(posedge clk);
    fab_check();
    for (int i = 0; i < pool_lines; i++) u_fabric.agent_op(i % 8, coh_line(i), OP_LOAD);
    // every enabled kind must have been applied, on contended lines where asked
    for (int k = 1; k < F_KINDS + 1; k++) begin
      if (u_fabric.kind_enabled(k) && u_fabric.fault_count[k] == 0)
        fail($sformatf("no fabric fault of kind %0d was applied", k));
      shared += u_fabric.fault_shared[k];
    end
    $display("fabric faults on snoops that several requests could have issued: %0d", shared);
    if (u_fabric.contended && shared == 0) fail("no fault landed on a contended line");
    pass();
  endtask

  // each fault kind once, each on a line of its own
  task automatic t_fab_each();
    bit [63:0] st[$];
    longint x;
    st.push_back(64'h0000_0000_ff00_ff00);
    // CLEAN to an SRI and to an SI
    x = coh_line(9000);
    u_fabric.inject(F_CLEAN_INV, x, 0, 2);
    dev_strobed(0, mkreq(1, 1, x * 64, 0, 6, 1), st);
    x = coh_line(9004);
    u_fabric.inject(F_CLEAN_INV, x, 0, 4);
    dev(1, mkreq(1, 1, x * 64, 0, 6, 1));
    // no answer to an SR, an SRI and an SI
    x = coh_line(9008);
    u_fabric.inject(F_MISSING, x, 0, 1);
    dev(2, mkreq(0, 1, x * 64, 0, 6, 1));
    x = coh_line(9012);
    u_fabric.inject(F_MISSING, x, 0, 2);
    dev_strobed(3, mkreq(1, 2, x * 64, 0, 6, 1), st);
    x = coh_line(9016);
    u_fabric.inject(F_MISSING, x, 0, 4);
    dev(0, mkreq(1, 2, x * 64, 0, 6, 1));
    // MODIFIED without its data on an SR and an SI
    x = coh_line(9020);
    u_fabric.agent_op(1, x, OP_STORE);
    u_fabric.inject(F_NO_DATA, x, 0, 1);
    dev(1, mkreq(0, 2, x * 64, 0, 6, 1));
    x = coh_line(9024);
    u_fabric.agent_op(2, x, OP_STORE);
    u_fabric.inject(F_NO_DATA, x, 0, 4);
    dev(2, mkreq(1, 2, x * 64, 0, 6, 1));
    // CPU lines delivered with poison marks to an SR and an SRI
    x = coh_line(9028);
    u_fabric.agent_op(3, x, OP_STORE);
    u_fabric.inject(F_POISON, x, 0, 1);
    dev(3, mkreq(0, 3, x * 64, 0, 6, 1));
    x = coh_line(9032);
    u_fabric.agent_op(4, x, OP_STORE);
    u_fabric.inject(F_POISON, x, 0, 2);
    dev_strobed(0, mkreq(1, 3, x * 64, 0, 6, 1), st);
    wait_quiet();
    // a stray response and a stray data beat on every slice, carried by reads of other lines
    for (int s = 0; s < NSLICE; s++) begin
      u_fabric.inject(F_STRAY, -1, 0, 7, s);
      u_fabric.inject(F_STRAY_DATA, -1, 0, 7, s);
    end
    for (int s = 0; s < NSLICE; s++)
      for (int k = 0; k < 2; k++) dev(s, mkreq(0, 4 + k, slice_line(coh_line(9100), s, k) * 64, 0, 6, 1));
    wait_quiet();
    fab_check();
    for (int k = 0; k < 9; k++) u_fabric.agent_op(k % 8, coh_line(9000 + 4 * k), OP_LOAD);
    for (int k = 0; k < 9; k++)
      if (!m_mem_current(coh_line(9000 + 4 * k)))
        fail($sformatf("line %h: memory differs from the line's value", coh_line(9000 + 4 * k)));
    pass();
  endtask

  // a read of port 0 fetched from a poisoned CPU line ahead of its ordering point, behind a
  // stalled write, is made stale by an agent store and fetched again, still poisoned, so each of
  // its two fetches logs RPOISON
  task automatic t_poison_stale_fetch();
    longint n0;
    for (int k = 0; k < 4; k++) begin
      longint head = slice_line(coh_line(9500 + 64 * k), 0, 0);
      longint x = slice_line(coh_line(9500 + 64 * k), 1, 0);
      n0 = srs_of(x);
      u_fabric.agent_op(k, x, OP_STORE);
      u_fabric.slow_line = head;
      u_fabric.slow_latency = 400;
      partial_write(0, 1, head);
      u_fabric.inject(F_POISON, x, -1, 1);
      dev(0, mkreq(0, 2, x * 64, 0, 6, 1));
      wait_snoop(x, snoops_of(x), "the read's SR");
      repeat (150) @(posedge clk);
      u_fabric.agent_op(k, x, OP_STORE);
      wait_quiet();
      u_fabric.slow_line = -1;
      $display("line %h: %0d SRs for the read", x, srs_of(x) - n0);
      if (srs_of(x) - n0 != 2)
        fail($sformatf("line %h: the stale read took %0d SRs, expected 2", x, srs_of(x) - n0));
    end
    fab_check();
    pass();
  endtask

  // under the fatal policy, narrow reads of clean bytes of lines whose other bytes are poisoned
  // return their data
  task automatic t_poison_clean_bytes();
    int masks[4] = '{32'h0000_00ff, 32'h0000_ff00, 32'h00ff_0000, 32'h0f00_0000};
    set_policy(1'b1);
    for (int k = 0; k < 4; k++) begin
      longint z = slice_line(coh_line(9800), k, 0);
      longint e0 = r_errors(k);
      u_fabric.agent_op(k, z, OP_STORE);
      u_fabric.inject(F_POISON, z, masks[k], 1);
      dev(k, mkreq(0, 3, z * 64 + 32, 0, 2, 1));
      wait_quiet();
      if (r_errors(k) != e0)
        fail($sformatf("line %h: a read of bytes 32 to 35 returned an error under the fatal policy, with poison marks %h",
                       z, masks[k]));
    end
    fab_check();
    pass();
  endtask
