  // error codes of the register map
  localparam int CODE_CROSS_4K = 1;
  localparam int CODE_DECODE = 4;
  localparam int CODE_WPOISON = 5;
  localparam int CODE_MEM_SLVERR = 9;
  localparam int CODE_MEM_DECERR = 10;
  localparam int CODE_RPOISON = 11;
  localparam int CODE_REFRESH = 12;

  // error log readback

  int log_read = 0;
  bit log_stop = 1'b0;

  function automatic longint log_address(int lo, int hi);
    return longint'({hi[15:0], lo});
  endfunction

  // take the queue head, match it against the model's predictions and pop it
  task automatic log_take(output bit found, output int info, output longint addr);
    int lo, hi;
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    found = info[31];
    if (!found) return;
    reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
    reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
    addr = log_address(lo, hi);
    m_record(info, addr);
    reg_write(m_reg("ERR_LOG_POP", 0), 1);
    log_read++;
  endtask

  task automatic log_pop(output bit found);
    int info;
    longint addr;
    log_take(found, info, addr);
  endtask

  task automatic log_empty();
    bit found;
    do log_pop(found); while (found);
  endtask

  // the record at the head must be exactly this one
  task automatic expect_log(int code, bit fatal, bit src, int unit, int id, longint addr);
    int info, lo, hi;
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
    reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
    if (!info[31]) fail($sformatf("no record in the queue, expected code %0d", code));
    if (info[3:0] != code || info[4] != fatal || info[5] != src || info[7:6] != unit ||
        info[15:8] != id || log_address(lo, hi) != addr[47:0])
      fail($sformatf("record %h address %h, expected code %0d fatal %0d src %0d unit %0d id %0d address %h",
                     info, log_address(lo, hi), code, fatal, src, unit, id, addr[47:0]));
    m_record(info, log_address(lo, hi));
    reg_write(m_reg("ERR_LOG_POP", 0), 1);
    log_read++;
  endtask

  task automatic expect_no_log();
    int info;
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    if (info[31]) fail($sformatf("unexpected record %h in the queue", info));
  endtask

  // read the queue empty; every prediction must have matched except those lost to overflow
  task automatic log_final();
    int overflow, info, lo, hi;
    repeat (200) @(posedge clk);
    log_empty();
    reg_read(m_reg("ERR_LOG_OVERFLOW", 0), overflow);
    m_records_final(overflow & 32'hffff);
    if (m_errors() > 0) fail("error records differ from the model's predictions");
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (m_records_expected(-1) > 0) begin
      reg_read(m_reg("ERR_FIRST_ADDR_LO", 0), lo);
      reg_read(m_reg("ERR_FIRST_ADDR_HI", 0), hi);
      if (!info[31]) fail("first-error registers empty after errors");
      m_first_record(info, log_address(lo, hi));
    end else if (info[31]) begin
      fail($sformatf("first-error registers hold %h without any error", info));
    end
  endtask

  task automatic expect_irq_status(bit nonfatal, bit fatal);
    int status;
    reg_read(m_reg("IRQ_STATUS", 0), status);
    if (status[1:0] != {fatal, nonfatal})
      fail($sformatf("IRQ_STATUS %h, expected FATAL %0d NONFATAL %0d", status, fatal, nonfatal));
  endtask

  // the interrupt outputs are registered, so they follow their status within a few cycles
  task automatic expect_irq_out(bit nonfatal, bit fatal);
    repeat (4) @(posedge clk);
    if (irq_nonfatal !== nonfatal || irq_fatal !== fatal)
      fail($sformatf("interrupt outputs nonfatal %0d fatal %0d, expected %0d %0d", irq_nonfatal,
                     irq_fatal, nonfatal, fatal));
  endtask

  task automatic set_policy(bit fatal);
    ctrl_value = fatal ? 3 : 1;
    reg_write(m_reg("CTRL", 0), ctrl_value);
    m_set_policy(int'(fatal));
  endtask

  // use case 4: random traffic with about one fault per 100 requests

  // port faults, then fabric faults
  localparam int UC4_PORT_KINDS = 8;
  localparam int UC4_KINDS = 13;
  localparam int UC4_POISON_LINES = 32;
  int uc4_count[UC4_KINDS];
  int uc4_pool = 1024;

  function automatic string uc4_name(int kind);
    case (kind)
      0: return "burst crossing 4 KB";
      1: return "FIXED burst to a coherent window";
      2: return "exclusive to a coherent window";
      3: return "WLAST early";
      4: return "WLAST late";
      5: return "blocked window";
      6: return "no window";
      7: return "poisoned write";
      8: return "CLEAN on SRI or SI";
      9: return "duplicate snoop response";
      10: return "missing snoop response";
      11: return "late snoop response";
      default: return "stray snoop response";
    endcase
  endfunction

  // poisoned writes go to lines of their own, which neither agents nor random reads touch, so
  // that every poisoned fetch is a predicted one
  function automatic longint poison_line(int k);
    return coh_line(4096 + k);
  endfunction

  function automatic int uc4_fabric_kind(int kind);
    case (kind)
      8: return F_CLEAN_INV;
      9: return F_DUPLICATE;
      10: return F_MISSING;
      11: return F_LATE;
      default: return F_STRAY;
    endcase
  endfunction

  function automatic req_t uc4_fault(int kind);
    req_t r = mkreq($urandom % 2, $urandom % 8, coh_line($urandom % uc4_pool) * 64, 0, 6, 1);
    case (kind)
      0: begin
        r.addr = COH_BASE + longint'($urandom % 4) * 4096 + 64'hfc0 + longint'($urandom % 2) * 32;
        r.len = 1 + $urandom % 3;
      end
      1: begin
        r.burst = 0;
        r.len = $urandom % 4;
      end
      2: r.lock = 1'b1;
      3: begin
        r.write = 1'b1;
        r.len = 1 + $urandom % 3;
        r.bad_last = 2'd1;
        r.partial = $urandom % 2;
      end
      4: begin
        r.write = 1'b1;
        r.len = $urandom % 4;
        r.bad_last = 2'd2;
      end
      5: r.addr = BLK_BASE + longint'($urandom % 1024) * 64;
      6: r.addr = UNMAPPED_BASE + longint'($urandom % 1024) * 64;
      default: begin
        r.write = 1'b1;
        r.addr = poison_line($urandom % UC4_POISON_LINES) * 64;
        r.user = user_of($urandom % 65536, 0, 0, 0, 1);
        r.partial = $urandom % 2;
      end
    endcase
    // keep the 4 KB page, except for the crossing
    if (kind != 0 && r.burst == 1 && ((r.addr & 12'hfff) + (longint'(r.len) + 1) * 64 > 4096))
      r.addr = r.addr & ~longint'(12'hfff);
    return r;
  endfunction

  // kinds drawn in turn by the random phase at the stated rate: the port faults, the memory
  // errors, then the fabric faults
  localparam int UC4_MEM_KINDS = 3;
  localparam int UC4_CYCLE = UC4_KINDS + UC4_MEM_KINDS;
  localparam int UC4_SPACING = 100;

  function automatic string uc4_mem_name(int kind);
    case (kind)
      MEM_READ: return "memory error on a read";
      MEM_WRITEBACK: return "memory error on a write-back";
      default: return "memory error on a refresh";
    endcase
  endfunction

  function automatic longint uc4_mem_errors(int kind);
    return g_slice[0].u_mem.err_count[kind] + g_slice[1].u_mem.err_count[kind] +
           g_slice[2].u_mem.err_count[kind] + g_slice[3].u_mem.err_count[kind];
  endfunction

  // accesses of one kind so far at the home node model of slice s, and the count at which it
  // answers the next one with an error, 0 when it answers none by count
  function automatic longint uc4_mem_accesses(int s, int kind);
    case (s)
      0: return kind == MEM_READ ? g_slice[0].u_mem.reads :
                kind == MEM_REFRESH ? g_slice[0].u_mem.refreshes : g_slice[0].u_mem.writes;
      1: return kind == MEM_READ ? g_slice[1].u_mem.reads :
                kind == MEM_REFRESH ? g_slice[1].u_mem.refreshes : g_slice[1].u_mem.writes;
      2: return kind == MEM_READ ? g_slice[2].u_mem.reads :
                kind == MEM_REFRESH ? g_slice[2].u_mem.refreshes : g_slice[2].u_mem.writes;
      default: return kind == MEM_READ ? g_slice[3].u_mem.reads :
                      kind == MEM_REFRESH ? g_slice[3].u_mem.refreshes : g_slice[3].u_mem.writes;
    endcase
  endfunction

  function automatic int uc4_mem_every(int s, int kind);
    case (s)
      0: return kind == MEM_READ ? g_slice[0].u_mem.rd_err_every :
                kind == MEM_REFRESH ? g_slice[0].u_mem.refresh_err_every : g_slice[0].u_mem.wr_err_every;
      1: return kind == MEM_READ ? g_slice[1].u_mem.rd_err_every :
                kind == MEM_REFRESH ? g_slice[1].u_mem.refresh_err_every : g_slice[1].u_mem.wr_err_every;
      2: return kind == MEM_READ ? g_slice[2].u_mem.rd_err_every :
                kind == MEM_REFRESH ? g_slice[2].u_mem.refresh_err_every : g_slice[2].u_mem.wr_err_every;
      default: return kind == MEM_READ ? g_slice[3].u_mem.rd_err_every :
                      kind == MEM_REFRESH ? g_slice[3].u_mem.refresh_err_every : g_slice[3].u_mem.wr_err_every;
    endcase
  endfunction

  function automatic int uc4_mem_queued(int kind);
    int n = 0;
    foreach (mem_faults_queued[i]) if (mem_faults_queued[i].kind == kind) n++;
    return n;
  endfunction

  // memory accesses of one kind on slice s, on lines that nothing else in the test uses. A refresh
  // is made by a device read of a line that an agent has just stored to
  int uc4_extra_lines[NSLICE];
  longint uc4_extra_q[$];

  task automatic uc4_mem_access(int kind, int s, int n);
    for (int i = 0; i < n; i++) begin
      automatic longint x = slice_line(coh_line(16384), s, uc4_extra_lines[s]);
      uc4_extra_lines[s]++;
      uc4_extra_q.push_back(x);
      if (kind == MEM_REFRESH) u_fabric.agent_op(i % NAGENT, x, OP_STORE);
      dev(i % NPORT, mkreq(kind == MEM_WRITEBACK, i % 8, x * 64, 0, 6, 1));
    end
  endtask

  // accesses of one kind added on slice first or last, whichever is nearer its next error by count
  task automatic uc4_count_up(int kind, int first, int last, inout int added);
    int best = -1;
    longint need = 0;
    for (int s = first; s <= last; s++) begin
      automatic int every = uc4_mem_every(s, kind);
      automatic longint left;
      if (every == 0) continue;
      left = every - uc4_mem_accesses(s, kind) % every;
      if (best < 0 || left < need) begin
        best = s;
        need = left;
      end
    end
    if (best < 0) fail("no home node model answers memory errors by count");
    uc4_mem_access(kind, best, int'(need));
    added += int'(need);
  endtask

  // The random phase can end with a memory error still due: a queued one whose kind of access did
  // not come again, or in the stress tests an error by count whose slice saw too few accesses of
  // its kind (refreshes above all, about 20 per slice at 500 requests per port). Accesses of that
  // kind are added until every queued error has been taken and every kind has been logged.
  task automatic uc4_take_mem_errors(bit stress, output int added);
    added = 0;
    for (int round = 0; round < 4; round++) begin
      automatic int earlier = added;
      for (int kind = 0; kind < UC4_MEM_KINDS; kind++) begin
        automatic int n = uc4_mem_queued(kind);
        uc4_mem_access(kind, kind, n);
        added += n;
      end
      // slice 0 answers SLVERR and slice 1 DECERR
      if (stress && m_records_expected(CODE_MEM_SLVERR) == 0) uc4_count_up(MEM_READ, 0, 0, added);
      if (stress && m_records_expected(CODE_MEM_DECERR) == 0) uc4_count_up(MEM_READ, 1, 1, added);
      if (stress && m_records_expected(CODE_REFRESH) == 0) uc4_count_up(MEM_REFRESH, 0, 1, added);
      if (added == earlier) return;
      wait_quiet();
      repeat (100) @(posedge clk);
    end
    fail("memory errors still due after four rounds of added accesses");
  endtask

  function automatic longint uc4_fabric_faults();
    longint n = 0;
    for (int k = 1; k < F_KINDS + 1; k++) n += u_fabric.fault_count[k];
    return n;
  endfunction

  task automatic t_uc4();
    int per_port = 500;
    int mode_sel = 0;
    int timeout = 512;
    int fault_every = 130;
    int requests = 0;
    int next_kind = 0;
    int planned;
    int directed;
    int slot = 0;
    int added;
    longint port_faults = 0;
    longint mem_total;
    longint injected;
    longint longest = 0;
    bit fatal = $test$plusargs("fatal");
    bit stress = $test$plusargs("stress");
    void'($value$plusargs("requests=%d", per_port));
    void'($value$plusargs("modes=%d", mode_sel));
    void'($value$plusargs("timeout=%d", timeout));
    if (mode_sel == 0) set_modes(0, 0, 0, 0);
    else if (mode_sel == 1) set_modes(1, 1, 0, 2);
    else set_modes(2, 2, 1, 2);
    reg_write(m_reg("TIMEOUT", 0), timeout);
    set_policy(fatal);
    // +req_limit lifts the bound for diagnosis only
    if (!$value$plusargs("req_limit=%d", req_limit)) req_limit = timeout + 2000;
    planned = (per_port * NPORT + UC4_POISON_LINES) / UC4_SPACING;
    $display("use case 4%s: %0d requests per port, modes %0d, timeout %0d, %s poison policy",
             stress ? " stress" : "", per_port, mode_sel, timeout, fatal ? "fatal" : "forward");

    // ordinary backpressure; BREADY and RREADY stay high and memory reads take 160 cycles
    port_pressure(20, 15, 20, 0, 0);
    mem_pressure(10, 10, 10, 0);
    // outbound snoops answered after 40 to 59 cycles, their data up to 3 cycles later
    u_fabric.snp_jitter = 20;
    u_fabric.sdata_delay_max = 3;
    u_fabric.osnp_stall = 10;
    u_fabric.timeout_cycles = timeout;
    if (stress) begin
      // memory errors by count on two slices, on top of the port and fabric faults
      g_slice[0].u_mem.rd_err_every = 331;
      g_slice[0].u_mem.wr_err_every = 307;
      g_slice[0].u_mem.refresh_err_every = 23;
      g_slice[1].u_mem.rd_err_every = 313;
      g_slice[1].u_mem.wr_err_every = 337;
      g_slice[1].u_mem.refresh_err_every = 29;
    end
    g_slice[1].u_mem.err_code = 3;
    for (int i = 0; i < uc4_pool; i++) u_fabric.pool.push_back(coh_line(i));
    u_fabric.agent_think = 40;
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;

    fork
      while (!log_stop) begin
        bit found;
        log_pop(found);
        if (!found) repeat (64) @(posedge clk);
      end
    join_none

    // one fabric fault of every kind queued ahead of the random ones
    begin
      bit [F_KINDS:0] kinds = '0;
      for (int k = UC4_PORT_KINDS; k < UC4_KINDS; k++) kinds[uc4_fabric_kind(k)] = 1'b1;
      u_fabric.inject_every_kind(kinds);
      directed = UC4_KINDS - UC4_PORT_KINDS;
    end
    if (!stress && planned < directed + UC4_PORT_KINDS + UC4_MEM_KINDS)
      fail($sformatf("%0d requests per port leave room for %0d faults, fewer than one of every kind",
                     per_port, planned));

    // the directed faults take the first slots, so the random phase starts its faults one slot
    // per directed fault later
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NPORT; p++) begin
        automatic bit fault_slot;
        automatic int kind;
        requests++;
        if (stress) begin
          fault_slot = requests % fault_every == fault_every / 2;
          kind = next_kind;
        end else begin
          fault_slot = slot < planned - directed &&
                       requests == (directed + slot) * UC4_SPACING + UC4_SPACING / 2;
          kind = slot % UC4_CYCLE;
        end
        if (fault_slot && !stress) slot++;
        if (fault_slot && !stress && kind >= UC4_PORT_KINDS && kind < UC4_PORT_KINDS + UC4_MEM_KINDS) begin
          automatic int mem_kind = kind - UC4_PORT_KINDS;
          automatic mem_fault_t f;
          f.kind = mem_kind;
          // SLVERR on reads and refreshes, DECERR on write-backs
          f.code = mem_kind == MEM_WRITEBACK ? 3 : 2;
          mem_faults_queued.push_back(f);
          dev(p, rand_req(p, uc4_pool, 32'h7_ffff));
        end else if (fault_slot && (stress ? kind >= UC4_PORT_KINDS : kind >= UC4_PORT_KINDS + UC4_MEM_KINDS)) begin
          automatic int fab_kind = stress ? kind : kind - UC4_MEM_KINDS;
          // the first snoop of the slice that the fault fits takes it
          u_fabric.inject(uc4_fabric_kind(fab_kind), -1, 0, fab_kind == 8 ? 6 : 7, $urandom % NSLICE);
          dev(p, rand_req(p, uc4_pool, 32'h7_ffff));
        end else if (fault_slot) begin
          dev(p, uc4_fault(kind));
          uc4_count[kind]++;
          port_faults++;
        end else if ($urandom % 40 == 0) begin
          // clean writes to the poisoned lines, so that poison marks are merged and overwritten
          dev(p, mkreq(1, $urandom % 8, poison_line($urandom % UC4_POISON_LINES) * 64, 0, 6, 1,
                       user_of($urandom % 65536, 0, 0, 0, 0), $urandom % 2));
        end else begin
          dev(p, rand_req(p, uc4_pool, 32'h7_ffff));
        end
        if (fault_slot && stress) next_kind = (next_kind + 1) % UC4_KINDS;
      end
      while (queued(0) > 6 || queued(1) > 6 || queued(2) > 6 || queued(3) > 6) @(posedge clk);
    end
    wait_quiet(150000);
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    repeat (200) @(posedge clk);
    uc4_take_mem_errors(stress, added);

    // read every poisoned line back once, whole, with nothing else running
    for (int k = 0; k < UC4_POISON_LINES; k++) begin
      dev(k % NPORT, mkreq(0, k % 8, poison_line(k) * 64, 0, 6, 1));
      requests++;
    end
    wait_quiet();
    for (int i = 0; i < uc4_pool; i++) u_fabric.agent_op(i % 8, coh_line(i), OP_LOAD);
    for (int k = 0; k < UC4_POISON_LINES; k++) u_fabric.agent_op(k % 8, poison_line(k), OP_LOAD);
    foreach (uc4_extra_q[i]) u_fabric.agent_op(i % 8, uc4_extra_q[i], OP_LOAD);

    log_stop = 1'b1;
    repeat (100) @(posedge clk);
    log_final();
    expect_irq_status(m_records_expected(-1) > m_records_expected(16), m_records_expected(16) > 0);

    for (int p = 0; p < NPORT; p++) if (u_fabric.longest(p) > longest) longest = u_fabric.longest(p);
    mem_total = uc4_mem_errors(MEM_READ) + uc4_mem_errors(MEM_WRITEBACK) + uc4_mem_errors(MEM_REFRESH);
    injected = port_faults + uc4_fabric_faults() + mem_total;
    $display("use case 4: %0d requests, %0d faults injected (%0d port, %0d fabric, %0d memory), one per %0d requests",
             requests, injected, port_faults, uc4_fabric_faults(), mem_total,
             requests / (injected > 0 ? injected : 1));
    for (int k = UC4_PORT_KINDS; k < UC4_KINDS; k++) uc4_count[k] = u_fabric.fault_count[uc4_fabric_kind(k)];
    for (int k = 0; k < UC4_KINDS; k++) $display("  %s: %0d", uc4_name(k), uc4_count[k]);
    for (int k = 0; k < UC4_MEM_KINDS; k++) $display("  %s: %0d", uc4_mem_name(k), uc4_mem_errors(k));
    $display("  refreshes by slice %0d %0d %0d %0d, accesses added to take memory errors still due %0d",
             uc4_mem_accesses(0, MEM_REFRESH), uc4_mem_accesses(1, MEM_REFRESH),
             uc4_mem_accesses(2, MEM_REFRESH), uc4_mem_accesses(3, MEM_REFRESH), added);
    for (int c = 1; c <= 13; c++)
      if (m_records_expected(c) > 0) $display("  records with code %2d: %0d", c, m_records_expected(c));
    $display("  records read back %0d, longest request %0d cycles (timeout plus 2,000: %0d)", log_read,
             longest, timeout + 2000);
    u_fabric.report();
    if (u_fabric.contended) begin
      longint shared = 0;
      for (int k = 1; k < F_KINDS; k++) shared += u_fabric.fault_shared[k];
      $display("  fabric faults on snoops that several requests could have issued: %0d", shared);
      if (shared == 0) fail("no fabric fault landed on a contended line");
    end
    for (int k = 0; k < UC4_KINDS; k++)
      if (uc4_count[k] == 0) fail($sformatf("no fault of kind '%s' was injected", uc4_name(k)));
    if (m_records_expected(CODE_MEM_SLVERR) == 0 || m_records_expected(CODE_MEM_DECERR) == 0 ||
        m_records_expected(CODE_REFRESH) == 0)
      fail("memory errors of every kind were not all injected");
    if (!stress) begin
      // every planned fault must have been taken, by a snoop or a memory access
      if (injected != requests / UC4_SPACING)
        fail($sformatf("%0d faults injected in %0d requests, expected exactly %0d (%0d fabric and %0d memory faults never taken)",
                       injected, requests, requests / UC4_SPACING,
                       u_fabric.force_q[0].size() + u_fabric.force_q[1].size() +
                       u_fabric.force_q[2].size() + u_fabric.force_q[3].size(),
                       mem_faults_queued.size()));
      if (longest > req_limit)
        fail($sformatf("a request took %0d cycles, beyond the timeout plus 2,000", longest));
    end
    pass();
  endtask

  // an owned, uncommitted write yields its line to another port's commit head
  task automatic t_yield();
    longint head = coh_line(1200);
    longint x = slice_line(coh_line(1210), (m_slice_of(head) + 1) % 4, 0);
    longint t0;
    bit [63:0] st[$];
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 400;
    // port 0: a head held up in the fabric, then a write of x that owns x behind it
    dev(0, mkreq(1, 1, head * 64, 0, 6, 1));
    st.push_back(64'h0000_0000_ffff_ffff);
    dev_strobed(0, mkreq(1, 2, x * 64, 0, 6, 1), st);
    repeat (100) @(posedge clk);
    if (b_done(0) != 0) fail("port 0 completed before its head was answered");
    // port 1: its commit head writes x, overlapping bytes
    st.delete();
    st.push_back(64'h0000_ffff_ffff_0000);
    t0 = cycle;
    dev_strobed(1, mkreq(1, 3, x * 64, 0, 6, 1), st);
    while (b_done(1) == 0) begin
      @(posedge clk);
      if (cycle - t0 > 1000) fail("port 1 write never completed");
    end
    $display("port 1 write completed %0d cycles after it was queued, port 0 completed %0d", cycle - t0,
             b_done(0));
    if (b_done(0) != 0)
      fail("port 1 completed only after port 0's head: the owned write did not yield");
    if (cycle - t0 > 300) fail($sformatf("port 1 write took %0d cycles", cycle - t0));
    wait_quiet();
    if (m_line_writes(x) != 2)
      fail($sformatf("line written %0d times, expected two device writes", m_line_writes(x)));
    if (m_last_writer(x) != 0) fail("the yielded write of port 0 did not land after port 1's");
    u_fabric.agent_op(1, x, OP_LOAD);
    u_fabric.agent_op(2, head, OP_LOAD);
    pass();
  endtask

  // poison under the fatal policy: the request, the fatal interrupt and the record
  task automatic t_fatal_poison();
    longint a = COH_BASE + 64'h0020_0000;
    longint b = COH_BASE + 64'h0020_1000;
    req_t r;
    reg_write(m_reg("IRQ_ENABLE", 0), 3);
    set_policy(1'b1);
    // poisoned write: SLVERR, memory untouched, one fatal record at the port
    dev(2, mkreq(1, 5, a, 1, 6, 1, user_of(9, 0, 0, 0, 1)));
    wait_quiet();
    if (m_line_writes(a >> 6) != 0 || m_line_writes((a >> 6) + 1) != 0)
      fail("a poisoned write reached memory under the fatal policy");
    expect_log(CODE_WPOISON, 1'b1, 1'b0, 2, 5, a);
    expect_no_log();
    expect_irq_status(1'b0, 1'b1);
    expect_irq_out(1'b0, 1'b1);
    // a poisoned burst with a misplaced WLAST fails its check first, so it logs once
    r = mkreq(1, 6, a + 128, 2, 6, 1, user_of(9, 0, 0, 0, 1));
    r.bad_last = 2'd1;
    dev(3, r);
    wait_quiet();
    expect_log(CODE_WPOISON, 1'b1, 1'b0, 3, 6, a + 128);
    expect_no_log();
    // the port keeps working
    dev(2, mkreq(1, 7, a, 0, 6, 1));
    dev(2, mkreq(0, 7, a, 0, 6, 1));
    wait_quiet();
    expect_no_log();
    if (m_line_writes(a >> 6) != 1) fail("a good write after the poisoned one did not land");
    // poisoned data in memory, written under the forward policy, then read under the fatal one
    reg_write(m_reg("IRQ_STATUS", 0), 3);
    expect_irq_out(1'b0, 1'b0);
    set_policy(1'b0);
    dev(1, mkreq(1, 8, b, 0, 6, 1, user_of(4, 0, 0, 0, 1), 1'b1));
    wait_quiet();
    expect_log(CODE_WPOISON, 1'b0, 1'b0, 1, 8, b);
    expect_irq_status(1'b1, 1'b0);
    expect_irq_out(1'b1, 1'b0);
    set_policy(1'b1);
    dev(0, mkreq(0, 9, b, 0, 6, 1));
    wait_quiet();
    expect_log(CODE_RPOISON, 1'b1, 1'b1, m_slice_of(b >> 6), 0, b);
    expect_no_log();
    expect_irq_status(1'b1, 1'b1);
    expect_irq_out(1'b1, 1'b1);
    // clearing the fatal status alone drops only the fatal output
    reg_write(m_reg("IRQ_STATUS", 0), 2);
    expect_irq_status(1'b1, 1'b0);
    expect_irq_out(1'b1, 1'b0);
    // the same read under the forward policy is answered OKAY with RUSER and logs a non-fatal record
    set_policy(1'b0);
    dev(0, mkreq(0, 10, b, 0, 6, 1));
    wait_quiet();
    expect_log(CODE_RPOISON, 1'b0, 1'b1, m_slice_of(b >> 6), 0, b);
    expect_irq_status(1'b1, 1'b0);
    log_final();
    pass();
  endtask

  // traffic during a drain and a window change

  bit drain_watch = 1'b0;
  int drain_handshakes = 0;

  always @(posedge clk)
    if (drain_watch)
      drain_handshakes += $countones(s_awvalid & s_awready) + $countones(s_arvalid & s_arready);

  task automatic t_drain();
    longint t0;
    longint nw = 64'h6000_0000;
    int status, value;
    bit err;
    // every port streams to lines of its own, so that no request waits on another port's
    port_pressure(10, 10, 10, 0, 0);
    for (int n = 0; n < 60; n++)
      for (int p = 0; p < NPORT; p++)
        dev(p, mkreq(n % 3 != 2, n % 8, COH_BASE + 64'h0010_0000 * (p + 1) + (n / 3) * 256, 3, 6, 1,
                     user_of(p, 0, 0, 0, 0), n % 2));
    repeat (300) @(posedge clk);

    // request the drain under load
    reg_write(m_reg("CTRL", 0), ctrl_value | 4);
    // the request takes effect in the cycle after the APB transfer; allow one more
    repeat (2) @(posedge clk);
    drain_watch = 1'b1;
    t0 = cycle;

    // a window write before the drained state is refused and leaves the register unchanged
    u_apb.write(m_reg("WIN_BASE_LO", 4), int'(nw >> 12), err);
    reg_read(m_reg("STATUS", 0), status);
    if (status[0]) fail("drained too early to test a refused window write; more traffic is needed");
    if (!err) fail("window write before STATUS.DRAINED completed without PSLVERR");
    reg_read(m_reg("WIN_BASE_LO", 4), value);
    if (value != 0) fail($sformatf("refused window write changed WIN_BASE_LO(4) to %h", value));

    do begin
      reg_read(m_reg("STATUS", 0), status);
      if (cycle - t0 > 20000) fail("STATUS.DRAINED never set under load");
    end while (!status[0]);
    $display("drained %0d cycles after DRAIN_REQ, requests held back %0d", cycle - t0,
             queued(0) + queued(1) + queued(2) + queued(3));
    if (status[11:8] != 4'hf || status[15:12] != 4'hf)
      fail($sformatf("STATUS %h: DRAINED without every port and slice idle", status));
    if (m_outstanding() != 0) fail("DRAINED while requests are outstanding");
    if (queued(0) + queued(1) + queued(2) + queued(3) == 0)
      fail("every request was accepted before the drain; the test holds nothing back");
    repeat (200) @(posedge clk);
    if (drain_handshakes != 0)
      fail($sformatf("%0d AW or AR handshakes while DRAIN_REQ was set", drain_handshakes));

    // drained: window writes are accepted
    set_window(4, 1, 1'b0, nw, nw + 64'h0fff);
    reg_read(m_reg("WIN_BASE_LO", 4), value);
    if (value != int'(nw >> 12)) fail($sformatf("WIN_BASE_LO(4) reads %h after a drained write", value));
    reg_read(m_reg("STATUS", 0), status);
    if (!status[0]) fail("DRAINED dropped while DRAIN_REQ is still set");

    // release: held requests and the new window are served
    drain_watch = 1'b0;
    undrain();
    reg_read(m_reg("STATUS", 0), status);
    if (status[0]) fail("DRAINED still set after DRAIN_REQ was cleared");
    for (int p = 0; p < NPORT; p++) dev(p, mkreq(1, 1, nw + p * 256, 3, 6, 1));
    wait_quiet();
    for (int p = 0; p < NPORT; p++) dev(p, mkreq(0, 2, nw + ((p + 1) % 4) * 256, 3, 6, 1));
    wait_quiet();
    for (int p = 0; p < NPORT; p++) u_fabric.agent_op(p, (nw >> 6) + p * 4, OP_LOAD);
    expect_no_log();
    pass();
  endtask

  // interrupt enables and clears, first-error capture, record queue overflow
  task automatic t_irq();
    int info, value;
    expect_irq_status(1'b0, 1'b0);
    reg_read(m_reg("IRQ_ENABLE", 0), value);
    if (value != 0) fail($sformatf("IRQ_ENABLE reads %h after reset", value));
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (info != 0) fail($sformatf("ERR_FIRST_INFO reads %h after reset", info));
    expect_irq_out(1'b0, 1'b0);

    // a non-fatal event sets its status whether or not it is enabled
    dev(0, mkreq(1, 1, UNMAPPED_BASE, 0, 6, 1));
    wait_quiet();
    expect_irq_status(1'b1, 1'b0);
    expect_irq_out(1'b0, 1'b0);
    reg_write(m_reg("IRQ_ENABLE", 0), 2);
    expect_irq_out(1'b0, 1'b0);
    reg_write(m_reg("IRQ_ENABLE", 0), 1);
    expect_irq_out(1'b1, 1'b0);
    // writing zeros, or the other bit, leaves the status
    reg_write(m_reg("IRQ_STATUS", 0), 0);
    reg_write(m_reg("IRQ_STATUS", 0), 2);
    expect_irq_status(1'b1, 1'b0);
    expect_irq_out(1'b1, 1'b0);
    reg_write(m_reg("IRQ_STATUS", 0), 1);
    expect_irq_status(1'b0, 1'b0);
    expect_irq_out(1'b0, 1'b0);
    // disabling masks the output and keeps the status
    dev(1, mkreq(0, 2, BLK_BASE + 64'h40, 0, 6, 1));
    wait_quiet();
    expect_irq_out(1'b1, 1'b0);
    reg_write(m_reg("IRQ_ENABLE", 0), 0);
    expect_irq_out(1'b0, 1'b0);
    expect_irq_status(1'b1, 1'b0);

    // a fatal event sets only the fatal status
    reg_write(m_reg("IRQ_STATUS", 0), 1);
    set_policy(1'b1);
    dev(2, mkreq(1, 3, COH_BASE + 64'h100, 0, 6, 1, user_of(1, 0, 0, 0, 1)));
    wait_quiet();
    set_policy(1'b0);
    expect_irq_status(1'b0, 1'b1);
    expect_irq_out(1'b0, 1'b0);
    reg_write(m_reg("IRQ_ENABLE", 0), 1);
    expect_irq_out(1'b0, 1'b0);
    reg_write(m_reg("IRQ_ENABLE", 0), 3);
    expect_irq_out(1'b0, 1'b1);
    reg_write(m_reg("IRQ_STATUS", 0), 2);
    expect_irq_status(1'b0, 1'b0);
    expect_irq_out(1'b0, 1'b0);

    // the first error holds the DECODE of port 0 until it is cleared
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (!info[31] || info[3:0] != CODE_DECODE || info[7:6] != 0 || info[15:8] != 1)
      fail($sformatf("ERR_FIRST_INFO %h, expected the DECODE of port 0 id 1", info));
    reg_write(m_reg("ERR_FIRST_INFO", 0), 32'h8000_0000);
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (info != 0) fail($sformatf("ERR_FIRST_INFO reads %h after its clear", info));
    reg_read(m_reg("ERR_FIRST_ADDR_LO", 0), value);
    if (value != 0) fail($sformatf("ERR_FIRST_ADDR_LO reads %h while VALID is 0", value));
    dev(3, mkreq(0, 4, COH_BASE + 64'h0fc0, 1, 6, 1));
    wait_quiet();
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (!info[31] || info[3:0] != CODE_CROSS_4K || info[7:6] != 3 || info[15:8] != 4)
      fail($sformatf("ERR_FIRST_INFO %h, expected the 4 KB crossing of port 3 id 4", info));
    expect_irq_out(1'b1, 1'b0);
    reg_write(m_reg("IRQ_STATUS", 0), 1);

    // the four records so far, in the order they were accepted
    expect_log(CODE_DECODE, 1'b0, 1'b0, 0, 1, UNMAPPED_BASE);
    expect_log(CODE_DECODE, 1'b0, 1'b0, 1, 2, BLK_BASE + 64'h40);
    expect_log(CODE_WPOISON, 1'b1, 1'b0, 2, 3, COH_BASE + 64'h100);
    expect_log(CODE_CROSS_4K, 1'b0, 1'b0, 3, 4, COH_BASE + 64'h0fc0);
    expect_no_log();
    reg_write(m_reg("ERR_LOG_POP", 0), 1);
    expect_no_log();

    // 40 events into the 32-entry queue: eight are counted as lost
    for (int i = 0; i < 40; i++) dev(i % NPORT, mkreq(0, i, UNMAPPED_BASE + i * 64, 0, 6, 1));
    wait_quiet();
    repeat (50) @(posedge clk);
    reg_read(m_reg("ERR_LOG_OVERFLOW", 0), value);
    if (value != 8) fail($sformatf("ERR_LOG_OVERFLOW reads %0d, expected 8", value));
    log_final();
    if (log_read != 36) fail($sformatf("%0d records read, expected 36", log_read));
    expect_irq_status(1'b1, 1'b0);
    pass();
  endtask
