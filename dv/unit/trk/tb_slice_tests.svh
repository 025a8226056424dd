// directed and random tests of one slice, selected by +test=

function automatic line_mask_t rand_strb(bit full);
  line_mask_t m;
  if (full) return '1;
  m = {$urandom, $urandom};
  if (m == '1 || m == '0) m[0] = !m[0];
  return m;
endfunction

task automatic wait_until_answered(int tag, int limit);
  int n;
  n = 0;
  while (ins[tag].busy) begin
    @(posedge clk);
    n++;
    if (n > limit) fail("inbound snoop not answered");
  end
endtask

function automatic int last_tag(line_addr_t a);
  for (int t = 255; t >= 0; t--) if (ins[t].busy && ins[t].addr == a) return t;
  return -1;
endfunction

task automatic wait_for(ref int flag, input int limit, input string what);
  int n;
  n = 0;
  while (flag == 0) begin
    @(posedge clk);
    n++;
    if (n > limit) fail(what);
  end
endtask

// cpu takes a line modified and stores a new value
task automatic cpu_own(line_addr_t a);
  int t;
  agent_snoop(a, ISNP_INVALIDATE);
  t = last_tag(a);
  wait_until_answered(t, 500);
  cpu_store(a);
  if (trace) $display("%0d cpu store line %h %h", cyc, a, exp_d[a][63:0]);
endtask

// a few writes and reads to distinct lines
task automatic t_basic();
  for (int k = 0; k < 8; k++) begin
    put_write(k % NUM_PORTS, line_of(k), rand_strb(k % 3 == 0), rand_line());
    put_read((k + 1) % NUM_PORTS, line_of(k + 8));
  end
  for (int k = 0; k < 8; k++) put_read(k % NUM_PORTS, line_of(k));
  drain(20000);
endtask

// idle read: cycles the slice spends from its queue head to the snoop and the memory read, and
// from the memory data to the pull answer; the pull is taken before the data arrives
task automatic t_rd_idle();
  int t_snp;
  int t_r;
  int t_pull;
  int t_pdata;
  line_addr_t a;
  a = line_of(3);
  put_read(0, a);
  t_snp   = -1;
  t_r     = -1;
  t_pull  = -1;
  t_pdata = -1;
  while (rd_done_count == 0) begin
    @(posedge clk);
    if (t_snp < 0 && dut.snp_req_valid) t_snp = cyc;
    if (t_r < 0 && m_rvalid && m_rready) t_r = cyc;
    if (t_pull < 0 && pull_valid && pull_ready) t_pull = cyc;
    if (t_pdata < 0 && pdata_valid) t_pdata = cyc;
    if (cyc > 2000) fail("idle read did not complete");
  end
  $display("head %0d snoop request %0d osnp %0d osnp handshake %0d AR %0d pull %0d R %0d answer %0d",
           rd[0][0].t_head, t_snp, first_osnp_cyc, first_osnp_hs_cyc, first_ar_cyc, t_pull, t_r,
           t_pdata);
  if (t_snp - rd[0][0].t_head > 4) fail("queue head to snoop request over 4 cycles");
  if (first_ar_cyc - first_osnp_hs_cyc != 1) fail("memory AR not in the cycle after the snoop handshake");
  if (t_pull < 0 || t_pull >= t_r) fail("pull not taken before the memory data");
  if (t_pdata - t_r > 3) fail("memory R to pull answer over 3 cycles");
  drain(2000);
endtask

// back-to-back requests of every port to one line, then to two lines, then a chain of writes
// that the hold carries from the first write's snoop to the last write
task automatic t_same_line();
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  int first[NUM_PORTS];
  a = line_of(1);
  b = line_of(2);
  c = line_of(3);
  for (int r = 0; r < 6; r++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_write(p, a, rand_strb(r == 2), rand_line());
      if (r % 2 == 1) put_read(p, a);
    end
  end
  drain(40000);
  for (int r = 0; r < 8; r++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_write(p, (r + p) % 2 ? a : b, rand_strb(p == 1), rand_line());
      put_read(p, (r + p) % 2 ? b : a);
    end
  end
  drain(40000);

  // two writes of every port in the same cycles, with no read and no inbound snoop. the first
  // answer is held so that every write of the chain waits when the first one is freed
  fab_hold      = 1'b1;
  fab_hold_addr = c;
  for (int p = 0; p < NUM_PORTS; p++) begin
    first[p] = wr_tail[p];
    put_write(p, c, rand_strb(p == 3), rand_line());
    put_write(p, c, rand_strb(0), rand_line());
  end
  wait_cycles(40);
  fab_hold = 1'b0;
  drain(4000);
  $display("write chain of %0d writes: %0d outbound snoops", 2 * NUM_PORTS, osnp_count[c]);
  if (osnp_count[c] != 1) fail("same-line write chain under the hold did not cost one snoop");
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int k = 0; k < 2; k++) begin
      if (wr[p][(first[p] + k) % SEQ_MOD].owned_count != 1) fail("chained write owned more than once");
    end
  end
endtask

// allocation caps and per-port reservations with the snoops of port 0 held
task automatic t_caps();
  int wr_lim;
  int rd_lim;
  wr_lim = WR_TRK - (NUM_PORTS - 1) * WR_TRK_RSV;
  if (wr_lim > WR_TRK_CAP) wr_lim = WR_TRK_CAP;
  rd_lim = RD_TRK - (NUM_PORTS - 1) * RD_TRK_RSV;
  if (rd_lim > RD_TRK_CAP) rd_lim = RD_TRK_CAP;
  spec = 0;
  fab_hold_all = 1'b1;
  for (int k = 0; k < wr_lim + 6; k++) put_write(0, line_of(100 + k), rand_strb(0), rand_line());
  for (int k = 0; k < rd_lim + 6; k++) put_read(0, line_of(400 + k));
  wait_cycles(300);
  $display("port 0 placed %0d writes (limit %0d) and %0d reads (limit %0d)", wpops[0], wr_lim,
           rpops[0], rd_lim);
  if (wpops[0] != wr_lim) fail("write trackers of one port beyond its share");
  if (rpops[0] != rd_lim) fail("read trackers of one port beyond its share");
  for (int p = 1; p < NUM_PORTS; p++) begin
    put_write(p, line_of(700 + p), rand_strb(0), rand_line());
    put_read(p, line_of(710 + p));
  end
  wait_cycles(100);
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (wpops[p] != 1 || rpops[p] != 1) fail("a port could not use its reserved trackers");
  end
  fab_hold_all = 1'b0;
  drain(60000);
endtask

// the answer in every state of a line
task automatic t_insnp();
  line_addr_t a;
  line_addr_t b;
  int t;
  int t0;

  // no tracker
  a = line_of(11);
  agent_snoop(a, ISNP_READ);
  t = last_tag(a);
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_MISS || ins[t].t_resp - ins[t].t_sent > 8) fail("no tracker: MISS at once");

  // outbound snoop outstanding: answer after the response
  snp_lat_min = 30;
  snp_lat_max = 30;
  a = line_of(12);
  put_read(1, a);
  while (!osnp_count.exists(a)) @(posedge clk);
  wait_cycles(2);
  agent_snoop(a, ISNP_READ);
  t = last_tag(a);
  wait_until_answered(t, 200);
  if (ins[t].t_resp <= last_cresp_cyc[a]) fail("answered before the outbound snoop's response");
  drain(2000);
  snp_lat_min = 8;
  snp_lat_max = 30;

  // read waiting for memory: MISS at once, INVALIDATE forces a refetch
  mem_rlat = 120;
  a = line_of(13);
  put_read(2, a);
  while (!last_cresp_cyc.exists(a)) @(posedge clk);
  wait_cycles(3);
  agent_snoop(a, ISNP_INVALIDATE);
  t = last_tag(a);
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_MISS || ins[t].t_resp - ins[t].t_sent > 10) fail("read fetching: MISS at once");
  cpu_store(a);
  drain(4000);
  if (refetch_count != 1) fail("the invalidated read was not fetched again");
  mem_rlat = 40;

  // write owned, not committed: released, then acquired again
  a = line_of(14);
  b = line_of(15);
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  put_write(0, a, rand_strb(0), rand_line());
  put_write(0, b, rand_strb(0), rand_line());
  wait_cycles(80);
  agent_snoop(b, ISNP_INVALIDATE);
  t = last_tag(b);
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_RELEASED) fail("owned write: RELEASED");
  cpu_store(b);
  fab_hold = 1'b0;
  drain(4000);
  if (osnp_count[b] != 2) fail("released write did not acquire its line again");

  // committed write: RELEASED after the write-back's data handshake
  a = line_of(16);
  isnp_lim  = 400;
  mem_w_pct = 0;
  put_write(1, a, rand_strb(0), rand_line());
  wait_cycles(60);
  agent_snoop(a, ISNP_READ);
  t = last_tag(a);
  wait_cycles(30);
  if (!ins[t].busy) fail("committed write answered before its write-back");
  mem_w_pct = 100;
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_RELEASED || ins[t].t_resp <= last_w_cyc[a]) fail("committed write: RELEASED after write-back");
  drain(2000);
  isnp_lim = 64;

  // full line answered MODIFIED, released before commit: the cpu line reaches memory first
  a = line_of(17);
  b = line_of(18);
  cpu_own(b);
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  put_write(2, a, rand_strb(0), rand_line());
  put_write(2, b, rand_strb(1), rand_line());
  wait_cycles(80);
  agent_snoop(b, ISNP_READ);
  t = last_tag(b);
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_RELEASED) fail("released full line: RELEASED");
  fab_hold = 1'b0;
  drain(4000);

  // read with its refresh outstanding: answered after the refresh's data handshake
  a = line_of(19);
  cpu_own(a);
  isnp_lim  = 400;
  mem_w_pct = 0;
  put_read(3, a);
  while (!last_cresp_cyc.exists(a)) @(posedge clk);
  wait_cycles(2);
  agent_snoop(a, ISNP_INVALIDATE);
  t = last_tag(a);
  wait_cycles(20);
  if (!ins[t].busy) fail("read answered before its refresh");
  mem_w_pct = 100;
  wait_until_answered(t, 100);
  if (ins[t].t_resp <= last_w_cyc[a]) fail("read answered before its refresh's data handshake");
  cpu_store(a);
  if (trace) $display("%0d cpu store line %h %h", cyc, a, exp_d[a][63:0]);
  drain(4000);
  isnp_lim = 64;

  // aborted partial write holding a cpu line: the cpu line is written back, SLVERR
  a = line_of(20);
  cpu_own(a);
  put_write(3, a, rand_strb(0), rand_line());
  wr[3][(wr_tail[3] - 1) % SEQ_MOD].abort = 1'b1;
  drain(4000);
endtask

// an owned write yields to another port's commit head waiting on its line
task automatic t_yield();
  line_addr_t a;
  line_addr_t b;
  int s;
  a = line_of(21);
  b = line_of(22);
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  put_write(0, a, rand_strb(0), rand_line());
  put_write(0, b, rand_strb(0), rand_line());
  wait_cycles(80);
  put_write(1, b, rand_strb(0), rand_line());
  s = wr_tail[1] - 1;
  for (int n = 0; n < 400 && !wr[1][s%SEQ_MOD].cpl; n++) @(posedge clk);
  if (!wr[1][s%SEQ_MOD].cpl) fail("commit head of port 1 was not given the line");
  fab_hold = 1'b0;
  drain(4000);
endtask

function automatic line_addr_t pick_line(int lines, int ns_lines);
  int k;
  k = $urandom_range(lines + ns_lines - 1);
  return (k < lines) ? line_of(k) : ns_line_of(k - lines);
endfunction

// random traffic of four ports and the cpu side on a few lines
task automatic t_random();
  int ops;
  int lines;
  int issued;
  int agent_pct;
  int ns_lines;
  agent_pct = 6;
  ns_lines  = 0;
  void'($value$plusargs("ns_lines=%d", ns_lines));
  ops   = 600;
  lines = 6;
  void'($value$plusargs("ops=%d", ops));
  void'($value$plusargs("lines=%d", lines));
  void'($value$plusargs("isnp_lim=%d", isnp_lim));
  void'($value$plusargs("agent_pct=%d", agent_pct));
  // lines start dirty in the cpu caches
  if ($test$plusargs("cpu_dirty")) begin
    for (int k = 0; k < lines; k++) begin
      line_addr_t a;
      a = line_of(k);
      touch(a);
      cpu_st[a] = CPU_M;
      set_exp(a, rand_line(), '0);
    end
  end
  issued = 0;
  while (issued < ops) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pct(20) && wr_tail[p] - wr_head[p] < 16 && wq_q[p].size() < 4) begin
        put_write(p, pick_line(lines, ns_lines), rand_strb(pct(35)), rand_line());
        issued++;
      end
      if (pct(12) && rq_q[p].size() < 4 && rd_tail[p] - rd_done_count < 64) begin
        int open;
        open = 0;
        for (int k = 0; k < RD_LINES; k++) if (rd[p][k].st != RD_DONE) open++;
        if (open < 8) begin
          put_read(p, pick_line(lines, ns_lines));
          issued++;
        end
      end
    end
    if (pct(agent_pct)) begin
      line_addr_t a;
      a = line_of($urandom_range(lines - 1));
      touch(a);
      if (!(ins_busy.exists(a) && ins_busy[a] != 0)) begin
        if (cpu_st[a] == CPU_M) begin
          if (pct(70)) cpu_store(a);
          else cpu_evict(a);
        end else begin
          agent_snoop(a, pct(50) ? ISNP_INVALIDATE : ISNP_READ);
        end
      end
    end
    for (int t = 0; t < 256; t++) begin
      if (ins[t].answered && ins[t].kind == ISNP_INVALIDATE && cpu_st[ins[t].addr] == CPU_M) begin
        cpu_store(ins[t].addr);
        ins[t].answered = 1'b0;
      end
    end
  end
  drain(100000);
  if (rerr_pct > 0 && rd_err_count == 0) fail("no read failed on a memory error");
  if (late_pct > 0 && !err_count.exists(ERR_TIMEOUT)) fail("no snoop timed out");
  if (clean_pct > 0 && !err_count.exists(ERR_CLEAN_INV)) fail("no CLEAN on SRI or SI reported");
  if (wpoison_pct > 0 && !err_count.exists(ERR_RPOISON)) fail("no poisoned read reported");
endtask

// requests and inbound snoops meeting on one line at every offset of a few cycles
task automatic t_races();
  int k;
  k = 30;
  // a second request reaching the cam as the first read's data arrives
  for (int d = 0; d < 24; d++) begin
    line_addr_t a;
    a = line_of(k++);
    put_read(0, a);
    wait_cycles(30 + d);
    if (d % 2) put_read(1, a);
    else put_write(1, a, rand_strb(0), rand_line());
    wait_cycles(4);
  end
  drain(20000);
  // a device write to an idle line and an inbound snoop around it
  for (int d = -3; d < 8; d++) begin
    line_addr_t a;
    a = line_of(k++);
    if (d < 0) begin
      agent_snoop(a, d % 2 ? ISNP_READ : ISNP_INVALIDATE);
      wait_cycles(-d);
      put_write(2, a, rand_strb(d == -2), rand_line());
    end else begin
      put_write(2, a, rand_strb(d == 3), rand_line());
      wait_cycles(d);
      agent_snoop(a, d % 2 ? ISNP_READ : ISNP_INVALIDATE);
    end
    wait_cycles(20);
  end
  drain(20000);
  // an inbound snoop queued ahead of a commit head's write, with the tracker reused at once
  for (int d = 0; d < 8; d++) begin
    line_addr_t a;
    a = line_of(k++);
    agent_snoop(a, ISNP_READ);
    wait_cycles(d);
    put_write(3, a, rand_strb(0), rand_line());
    for (int j = 0; j < 4; j++) put_write(3, line_of(200 + j), rand_strb(1), rand_line());
    wait_cycles(10);
  end
  drain(20000);
endtask

// failed writes give their trackers and lines back: timeouts with late answers, then CLEAN
task automatic t_fail_free();
  int n;
  int q;
  int done;
  int n_cycles;
  req_tmo  = TIMEOUT_MIN;
  late_min = 260;
  n = 3 * WR_TRK;
  q = WR_TRK / 2;

  // every snoop answered after its timeout, inside the response bound; two lines cpu-dirty
  late_pct = 100;
  for (int k = 0; k < 2; k++) begin
    touch(line_of(60 + k));
    cpu_st[line_of(60 + k)] = CPU_M;
    set_exp(line_of(60 + k), rand_line(), '0);
  end
  for (int k = 0; k < n; k++) put_write(k % NUM_PORTS, line_of(60 + k), rand_strb(k % 2 == 0), rand_line());
  drain(3 * n * RESP_BOUND);
  for (int k = 0; k < n; k++) begin
    if (osnp_count[line_of(60 + k)] != 1) fail("timed-out write snooped again");
  end

  // new writes to lines in quarantine wait for its end
  for (int k = 0; k < q; k++) put_write(k % NUM_PORTS, line_of(60 + 2 * n + k), rand_strb(0), rand_line());
  n_cycles = 0;
  done = 0;
  while (done < q) begin
    @(posedge clk);
    done = 0;
    for (int k = 0; k < q; k++) if (osnp_hs.exists(line_of(60 + 2 * n + k))) done++;
    if (++n_cycles > 2000) fail("writes of the quarantine round not snooped");
  end
  late_pct = 0;
  done = wr_cpl_count;
  n_cycles = 0;
  while (wr_cpl_count == done) begin
    @(posedge clk);
    if (++n_cycles > TIMEOUT_MIN + 1000) fail("timed-out write did not complete");
  end
  for (int k = 0; k < q; k++) put_write((k + 1) % NUM_PORTS, line_of(60 + 2 * n + k), rand_strb(1), rand_line());
  drain(4 * RESP_BOUND);
  for (int k = 0; k < q; k++) begin
    line_addr_t a;
    a = line_of(60 + 2 * n + k);
    if (osnp_hs[a].size() != 2) fail("write behind a quarantine did not take one snoop");
    if (osnp_hs[a][1] - osnp_hs[a][0] < RESP_BOUND) fail("line snooped again inside its quarantine");
  end

  // every tracker serves good writes afterwards
  for (int k = 0; k < n; k++) put_write((k + 2) % NUM_PORTS, line_of(60 + k), rand_strb(k % 3 == 0), rand_line());
  drain(20000);

  // CLEAN on SRI and SI fails the write at once
  clean_pct = 100;
  for (int k = 0; k < n; k++) put_write(k % NUM_PORTS, line_of(60 + n + k), rand_strb(k % 2 == 1), rand_line());
  drain(20000);
  clean_pct = 0;
  for (int k = 0; k < n; k++) put_write((k + 3) % NUM_PORTS, line_of(60 + n + k), rand_strb(k % 2 == 0), rand_line());
  drain(20000);
  for (int k = 0; k < n; k++) begin
    if (osnp_count[line_of(60 + n + k)] != 2) fail("write after a CLEAN failure did not take one snoop");
  end
  if (!err_count.exists(ERR_TIMEOUT) || !err_count.exists(ERR_CLEAN_INV)) fail("no failure records");
  $display("timeouts %0d, CLEAN failures %0d", err_count[ERR_TIMEOUT], err_count[ERR_CLEAN_INV]);
  if (err_count[ERR_TIMEOUT] != n + q || err_count[ERR_CLEAN_INV] != n) fail("failure records");
endtask

// one release request per inbound snoop that finds an owned write, and one reacquire each
task automatic t_release_count();
  line_addr_t head;
  int base;
  int t;
  head = line_of(140);
  fab_hold      = 1'b1;
  fab_hold_addr = head;
  put_write(0, head, rand_strb(0), rand_line());
  base = wr_tail[0];
  for (int k = 0; k < 4; k++) put_write(0, line_of(141 + k), rand_strb(k == 1), rand_line());
  wait_cycles(100);
  for (int k = 0; k < 4; k++) begin
    if (!wr[0][(base + k) % SEQ_MOD].owned) fail("write behind the held head not owned");
  end

  // snoop each owned write once; its release is granted and it acquires the line again
  for (int k = 0; k < 4; k++) begin
    agent_snoop(line_of(141 + k), k % 2 ? ISNP_READ : ISNP_INVALIDATE);
    t = last_tag(line_of(141 + k));
    wait_until_answered(t, 100);
    if (ins[t].resp != IRESP_RELEASED) fail("owned write: RELEASED");
    if (k % 2 == 0) cpu_store(line_of(141 + k));
    wait_cycles(60);
  end
  wait_cycles(100);
  for (int k = 0; k < 4; k++) begin
    if (wr[0][(base + k) % SEQ_MOD].rel_reqs != 1) fail("release requests per inbound snoop");
    if (!wr[0][(base + k) % SEQ_MOD].owned || wr[0][(base + k) % SEQ_MOD].owned_count != 2) fail("released write not owned again");
  end
  if (rel_count != 4 || rel_granted != 4) fail("release count");
  fab_hold = 1'b0;
  drain(4000);
  for (int k = 0; k < 4; k++) if (osnp_count[line_of(141 + k)] != 2) fail("snoops of a released write");
  if (rel_count != 4) fail("release request after the reacquire");
endtask

// a read fetched before an older write of its port, or a write of another port, gains its line
task automatic t_stale_own();
  line_addr_t a;
  line_addr_t head;
  wline_t held;
  int r;
  int n_cycles;

  // the older write of the same port reaches the slice after the read has its data
  for (int k = 0; k < 4; k++) begin
    a = line_of(160 + k);
    put_write(k, a, rand_strb(k == 3), rand_line());
    held = wq_q[k].pop_back();
    r = rd_tail[k];
    put_read(k, a);
    n_cycles = 0;
    while (!rd_holds_data(k, r % RD_LINES)) begin
      @(posedge clk);
      if (++n_cycles > 1000) fail("read not ready");
    end
    wait_cycles(10);
    wq_q[k].push_back(held);
    drain(4000);
    if (refetch_count != k + 1) fail("read holding its data was not fetched again when the write took the line");
  end

  // a write of another port takes the line while the read waits for its own head
  head = line_of(170);
  fab_hold      = 1'b1;
  fab_hold_addr = head;
  put_write(0, head, rand_strb(0), rand_line());
  a = line_of(171);
  r = rd_tail[0];
  put_read(0, a);
  n_cycles = 0;
  while (!rd_holds_data(0, r % RD_LINES)) begin
    @(posedge clk);
    if (++n_cycles > 1000) fail("read not ready");
  end
  put_write(1, a, rand_strb(0), rand_line());
  wait_cycles(100);
  fab_hold = 1'b0;
  drain(4000);
  if (refetch_count != 5) fail("read holding its data was not fetched again when another port took the line");

  // a write that skips its snoop (NS honoured on a coherent line) takes the line at once
  head = line_of(172);
  fab_hold      = 1'b1;
  fab_hold_addr = head;
  put_write(2, head, rand_strb(0), rand_line());
  a = line_of(173);
  r = rd_tail[2];
  put_read(2, a);
  n_cycles = 0;
  while (!rd_holds_data(2, r % RD_LINES)) begin
    @(posedge clk);
    if (++n_cycles > 1000) fail("read not ready");
  end
  put_write(3, a, rand_strb(0), rand_line(), 1'b1);
  n_cycles = 0;
  while (!wr[3][(wr_tail[3] - 1) % SEQ_MOD].ns_done) begin
    @(posedge clk);
    if (++n_cycles > 1000) fail("write that skips its snoop not written");
  end
  fab_hold = 1'b0;
  drain(4000);
  if (refetch_count != 6) fail("read holding its data was not fetched again when a write skipping its snoop took the line");
endtask

// reads under the fatal poison policy whose first fetch is poisoned and whose line is
// invalidated before their ordering point: each is fetched again, and fails with a fatal record
// only where the second fetch is poisoned too
task automatic t_stale_poison_fatal();
  line_addr_t head;
  line_addr_t a;
  int r;
  int n_cycles;

  rd_fatal = 1'b1;
  for (int k = 0; k < 2; k++) begin
    head = line_of(180 + 2 * k);
    a = line_of(181 + 2 * k);

    // cpu holds the line modified and poisoned
    cpu_own(a);
    set_exp(a, exp_d[a], line_mask_t'({$urandom, $urandom}) | line_mask_t'(1));

    // an older write of the port stays uncommitted, so the read waits for its ordering point
    ord_stop[0] = 1'b1;
    put_write(0, head, rand_strb(0), rand_line());
    r = rd_tail[0];
    put_read(0, a);
    n_cycles = 0;
    while (!rd_holds_data(0, r % RD_LINES)) begin
      @(posedge clk);
      if (++n_cycles > 1000) fail("read not ready");
    end

    // the cpu takes the line back and stores, poisoned again on the second pass
    cpu_own(a);
    if (k == 1) set_exp(a, exp_d[a], '1);
    wait_cycles(20);
    ord_stop[0] = 1'b0;
    drain(4000);
    if (refetch_count != k + 1) fail("stale poisoned read was not fetched again");
    if (rd_err_count != k) fail("read failed without a poisoned fetch after its ordering point");
  end
  if (!err_count.exists(ERR_RPOISON) || err_count[ERR_RPOISON] != 1) fail("fatal poison record count");
  rd_fatal = 1'b0;
endtask

// reads of a line with poison marks in bytes 8 to 15, from memory or from a cpu's modified copy,
// under both policies. a read counts the poison only in the bytes it returns: one RPOISON record,
// and SLVERR under the fatal policy, when its bytes include a marked one, otherwise OKAY with the
// line and no record
task automatic t_poison_span();
  line_mask_t marks;
  int spans[3][2] = '{'{0, 7}, '{15, 15}, '{16, 63}};
  int k;

  marks = line_mask_t'(64'h0000_0000_0000_ff00);
  rpoison_counted = 1'b1;
  k = 0;
  for (int fatal = 0; fatal < 2; fatal++) begin
    for (int modified = 0; modified < 2; modified++) begin
      for (int j = 0; j < 3; j++) begin
        line_addr_t a;
        bit hit;
        int rec[2];
        int failed;

        a = line_of(200 + k);
        touch(a);
        if (modified) begin
          cpu_own(a);
          set_exp(a, exp_d[a], marks);
        end else begin
          set_exp(a, exp_d[a], marks);
          mem_p[a] = marks;
        end
        hit = (marks & span_mask('{lo: LINE_OFFSET_W'(spans[j][0]),
                                      hi: LINE_OFFSET_W'(spans[j][1])})) != '0;
        rec    = rpoison_count;
        failed = rd_err_count;
        rd_fatal = 1'(fatal);
        put_read(k % NUM_PORTS, a, spans[j][0], spans[j][1]);
        drain(4000);
        if (rpoison_count[fatal] != rec[fatal] + int'(hit) || rpoison_count[1-fatal] != rec[1-fatal])
          fail($sformatf("line %h bytes %0d to %0d fatal %0d modified %0d: %0d RPOISON records, %0d expected",
                         a, spans[j][0], spans[j][1], fatal, modified,
                         rpoison_count[0] + rpoison_count[1] - rec[0] - rec[1], int'(hit)));
        if (rd_err_count != failed + int'(hit && fatal == 1))
          fail($sformatf("line %h bytes %0d to %0d fatal %0d modified %0d: read %s", a, spans[j][0],
                         spans[j][1], fatal, modified, rd_err_count != failed ? "failed" : "not failed"));
        k++;
      end
    end
  end
  rd_fatal = 1'b0;
  check_memory();
endtask

// a released write keeps its age: the older of two waiting writes, neither a commit head, goes first
task automatic t_elect_age();
  line_addr_t head;
  line_addr_t a;
  int older;
  int younger;
  int t;
  int n_cycles;
  head = line_of(180);
  a    = line_of(181);
  fab_hold      = 1'b1;
  fab_hold_addr = head;

  // both ports' commit heads wait on the held line
  put_write(0, head, rand_strb(0), rand_line());
  put_write(1, head, rand_strb(0), rand_line());
  older = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(100);
  if (!wr[0][older % SEQ_MOD].owned) fail("older write not owned");
  younger = wr_tail[1];
  put_write(1, a, rand_strb(0), rand_line());
  wait_cycles(30);

  // the release puts the older write back among the waiters, and it wins the election
  agent_snoop(a, ISNP_INVALIDATE);
  t = last_tag(a);
  wait_until_answered(t, 100);
  if (ins[t].resp != IRESP_RELEASED) fail("owned write: RELEASED");
  cpu_store(a);
  n_cycles = 0;
  while (wr[0][older % SEQ_MOD].owned_count < 2 && wr[1][younger % SEQ_MOD].owned_count == 0) begin
    @(posedge clk);
    if (++n_cycles > 1000) fail("no write took the line after the release");
  end
  if (wr[1][younger % SEQ_MOD].owned_count != 0) fail("younger waiting write elected ahead of the released older one");
  fab_hold = 1'b0;
  drain(4000);
endtask

// the yield limit of the election (Requests that meet, Election)
localparam int SPEC_YIELD_LIMIT = 256;

// an owned write that has not committed yields once to a read whose ordering point has passed
task automatic t_yield_read();
  line_addr_t head;
  line_addr_t a;
  int w;
  int r;
  int n_cycles;
  head = line_of(200);
  a    = line_of(201);
  // port 0's commit head owns its line and does not commit
  ord_stop[0] = 1'b1;
  put_write(0, head, rand_strb(0), rand_line());
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(100);
  if (!wr[0][w % SEQ_MOD].owned) fail("write behind the stopped head not owned");

  // port 1 has no write, so the read has passed its ordering point
  r = rd_tail[1];
  put_read(1, a);
  n_cycles = 0;
  while (rd[1][r % RD_LINES].st != RD_DONE) begin
    @(posedge clk);
    if (++n_cycles > 400 + SPEC_YIELD_LIMIT) fail("passed read waited on an owned write that has not committed");
  end
  $display("passed read served after %0d cycles (bound %0d)", n_cycles, 400 + SPEC_YIELD_LIMIT);
  wait_cycles(100);
  if (wr[0][w % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield exactly once");
  if (wr[0][w % SEQ_MOD].owned_count != 2) fail("yielded write not owned again");
  ord_stop[0] = 1'b0;
  drain(4000);
endtask

// a read whose ordering point is ahead does not take the line from an owned write
task automatic t_no_yield_ahead();
  line_addr_t head;
  line_addr_t a;
  int w;
  int r;
  head = line_of(210);
  a    = line_of(211);
  fab_hold      = 1'b1;
  fab_hold_addr = head;
  put_write(0, head, rand_strb(0), rand_line());
  put_write(1, head, rand_strb(0), rand_line());
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(100);
  if (!wr[0][w % SEQ_MOD].owned) fail("write behind the held head not owned");

  // the read of port 1 is ordered behind its head, which waits on the held line
  r = rd_tail[1];
  put_read(1, a);
  wait_cycles(300);
  if (wr[0][w % SEQ_MOD].rel_reqs != 0) fail("owned write yielded to a read ahead of its ordering point");
  if (wr[0][w % SEQ_MOD].owned_count != 1) fail("owned write left its line");
  if (rd[1][r % RD_LINES].st == RD_DONE) fail("read returned ahead of its ordering point");
  fab_hold = 1'b0;
  drain(4000);
endtask

// writes that are not commit heads never take a line from each other, and after a yield to a
// read the oldest of them wins the line again
task automatic t_no_ping_pong();
  line_addr_t head;
  line_addr_t a;
  int older;
  int younger;
  int r;
  int n_cycles;
  head = line_of(220);
  a    = line_of(221);
  // the commit heads of ports 0 and 1 own their lines and do not commit. they write different
  // lines, because two stopped commit heads of one line would take it from each other
  ord_stop[0] = 1'b1;
  ord_stop[1] = 1'b1;
  put_write(0, head, rand_strb(0), rand_line());
  put_write(1, line_of(222), rand_strb(0), rand_line());
  older = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(60);
  if (!wr[0][older % SEQ_MOD].owned) fail("older write not owned");
  younger = wr_tail[1];
  put_write(1, a, rand_strb(0), rand_line());
  wait_cycles(120);
  if (wr[0][older % SEQ_MOD].rel_reqs != 0) fail("owned write yielded to a write that is not a commit head");
  if (wr[1][younger % SEQ_MOD].owned_count != 0) fail("waiting write took a line owned by another");

  // a read of port 2 takes the line once, ahead of both waiting writes
  r = rd_tail[2];
  put_read(2, a);
  n_cycles = 0;
  while (rd[2][r % RD_LINES].st != RD_DONE) begin
    @(posedge clk);
    if (++n_cycles > 200 + SPEC_YIELD_LIMIT) fail("passed read waited on an owned write that has not committed");
  end
  $display("passed read served after %0d cycles (bound %0d)", n_cycles, 200 + SPEC_YIELD_LIMIT);
  wait_cycles(120);
  if (wr[0][older % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield exactly once");
  if (wr[0][older % SEQ_MOD].owned_count != 2) fail("older write did not win the line after the read");
  if (wr[1][younger % SEQ_MOD].owned_count != 0 || wr[1][younger % SEQ_MOD].rel_reqs != 0) fail("line passed between waiting writes");
  ord_stop[0] = 1'b0;
  ord_stop[1] = 1'b0;
  drain(4000);
endtask

// one new line per cycle into the slice from four ports
task automatic t_rate();
  int n;
  int t0;
  int t1;
  int total;
  n = 150;
  snp_lat_min = 10;
  snp_lat_max = 20;
  for (int k = 0; k < n; k++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      put_write(p, line_of(1000 + k * NUM_PORTS + p), rand_strb(k % 2 == 0), rand_line());
    end
  end
  t0 = -1;
  t1 = -1;
  total = 0;
  while (total < n * NUM_PORTS) begin
    @(posedge clk);
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) total += wpops[p] + rpops[p];
    if (t0 < 0 && total >= 100) t0 = cyc;
    if (t1 < 0 && total >= n * NUM_PORTS - 100) t1 = cyc;
    if (cyc > 20000) fail("queues did not drain");
  end
  $display("%0d lines placed in %0d cycles", n * NUM_PORTS - 200, t1 - t0);
  if (real'(n * NUM_PORTS - 200) / real'(t1 - t0) < 0.95) fail("slice took less than one line per cycle");
  drain(40000);
endtask

// writes of one line wait behind a held snoop; every write after the first takes the line by
// handover when its predecessor is freed, so the chain costs one snoop
task automatic t_handover_chain();
  line_addr_t a;
  line_addr_t b;
  int first[NUM_PORTS];
  a = line_of(300);
  b = line_of(301);
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  for (int k = 0; k < 5; k++) put_write(0, a, rand_strb(k == 3), rand_line());
  wait_cycles(60);
  fab_hold = 1'b0;
  drain(4000);
  if (osnp_count[a] != 1) fail("same-port write chain did not cost one snoop");

  // the same across ports, each port's first write its commit head
  fab_hold      = 1'b1;
  fab_hold_addr = b;
  for (int p = 0; p < NUM_PORTS; p++) begin
    first[p] = wr_tail[p];
    put_write(p, b, rand_strb(p == 2), rand_line());
    put_write(p, b, rand_strb(0), rand_line());
  end
  wait_cycles(60);
  fab_hold = 1'b0;
  drain(4000);
  if (osnp_count[b] != 1) fail("write chain of four ports did not cost one snoop");

  // a read whose ordering point has passed takes the held line without a snoop inside a chain
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(10);
  put_read(1, a);
  put_write(2, a, rand_strb(0), rand_line());
  wait_cycles(40);
  fab_hold = 1'b0;
  drain(4000);
  if (osnp_count[a] != 2) fail("passed read inside a write chain took a snoop");
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int k = 0; k < 2; k++) begin
      if (wr[p][(first[p] + k) % SEQ_MOD].owned_count != 1) fail("chained write owned more than once");
    end
  end

endtask

// an agent load between two writes of one line ends the hold, so the second write snoops after
// the answer. the load arrives at every offset around the first write's data handshake
task automatic t_handover_agent();
  for (int d = -6; d <= 12; d++) begin
    line_addr_t a;
    int w1;
    int w2;
    int t;
    int t_go;
    a = line_of(320 + d);
    touch(a);
    w1 = wr_tail[0];
    mem_w_pct = 0;
    put_write(0, a, rand_strb(0), rand_line());
    w2 = wr_tail[0];
    put_write(0, a, rand_strb(0), rand_line());
    while (!wr[0][w1 % SEQ_MOD].committed) @(posedge clk);
    wait_cycles(20);
    if (d < 0) begin
      agent_snoop(a, ISNP_READ);
      wait_cycles(-d);
      mem_w_pct = 100;
    end else begin
      mem_w_pct = 100;
      wait_cycles(d);
      agent_snoop(a, ISNP_READ);
    end
    t_go = cyc;
    t = last_tag(a);
    wait_until_answered(t, 200);
    drain(4000);
    if (trace) $display("offset %0d: answer %s at %0d, snoops %0d", d, ins[t].resp.name(), ins[t].t_resp - t_go, osnp_count[a]);
    // the second write kept the line only if the answer came after it was written
    if (osnp_count[a] == 1) begin
      if (!wr[0][w2 % SEQ_MOD].committed || ins[t].t_resp < wr[0][w2 % SEQ_MOD].t_cmt) begin
        fail("second write kept a line that the agent loaded");
      end
      if (ins[t].resp != IRESP_RELEASED) fail("line held by a handover answered MISS");
    end else if (osnp_count[a] == 2) begin
      if (osnp_hs[a][1] <= ins[t].t_resp) fail("second write snooped ahead of the inbound answer");
    end else begin
      fail("snoops of a two-write chain");
    end
  end
endtask

// a failed, quarantined or non-snooped first write holds nothing, so the next write snoops
task automatic t_handover_none();
  line_addr_t a;
  int w;
  int t;

  // CLEAN on SRI while an agent keeps the line clean
  a = line_of(350);
  agent_snoop(a, ISNP_READ);
  t = last_tag(a);
  wait_until_answered(t, 100);
  fault_addr  = a;
  fault_clean = 1'b1;
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  put_write(0, a, rand_strb(0), rand_line());
  drain(4000);
  if (!wr[0][w % SEQ_MOD].failed) fail("first write did not fail on CLEAN");
  if (osnp_count[a] != 2) fail("write after a failed write took no snoop");

  // snoop timeout and quarantine
  a = line_of(351);
  fault_addr = a;
  fault_late = 1'b1;
  late_seen  = 1'b1;
  req_tmo    = TIMEOUT_MIN;
  w = wr_tail[1];
  put_write(1, a, rand_strb(0), rand_line());
  put_write(1, a, rand_strb(1), rand_line());
  drain(4 * RESP_BOUND);
  if (!wr[1][w % SEQ_MOD].failed) fail("first write did not time out");
  if (osnp_count[a] != 2) fail("write after a quarantined write took no snoop");
  req_tmo = TIMEOUT_MAX;

  // first write skips its snoop while the agent keeps a copy
  a = line_of(352);
  agent_snoop(a, ISNP_READ);
  t = last_tag(a);
  wait_until_answered(t, 100);
  put_write(2, a, rand_strb(0), rand_line(), 1'b1);
  put_write(2, a, rand_strb(0), rand_line());
  drain(4000);
  if (osnp_count[a] != 1) fail("write after a write that skipped its snoop took no snoop");
endtask

// a read that has waited YIELD_LIMIT cycles is elected ahead of older waiting writes, and
// before that it waits like any other request
task automatic t_elect_late();
  line_addr_t a;
  int w0;
  int w2;
  int r;
  int t_join;
  // the commit heads of ports 0 and 2 own their lines and do not commit
  ord_stop[0] = 1'b1;
  ord_stop[2] = 1'b1;
  a = line_of(361);
  put_write(0, line_of(360), rand_strb(0), rand_line());
  put_write(2, line_of(362), rand_strb(0), rand_line());
  w0 = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(60);
  if (!wr[0][w0 % SEQ_MOD].owned) fail("write behind the commit head not owned");
  w2 = wr_tail[2];
  put_write(2, a, rand_strb(0), rand_line());
  wait_cycles(20);
  r = rd_tail[1];
  put_read(1, a);
  t_join = cyc;
  while (rd[1][r % RD_LINES].st != RD_DONE) begin
    @(posedge clk);
    if (cyc - t_join > 400 + YIELD_LIMIT) fail("late read not served");
    if (wr[2][w2 % SEQ_MOD].owned_count != 0) fail("younger waiting write elected ahead of the late read");
  end
  if (cyc - t_join < YIELD_LIMIT) fail("read served before it waited YIELD_LIMIT cycles");
  if (wr[0][w0 % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield once to the late read");
  wait_cycles(150);
  if (wr[0][w0 % SEQ_MOD].owned_count != 2) fail("older write did not win the line after the read");
  if (wr[2][w2 % SEQ_MOD].owned_count != 0) fail("younger write took the line ahead of the older one");
  ord_stop[0] = 1'b0;
  ord_stop[2] = 1'b0;
  drain(4000);
endtask

// an owned commit head that has not committed keeps its line against a late read
task automatic t_head_keeps();
  line_addr_t a;
  int w;
  int r;
  a = line_of(370);
  ord_stop[0] = 1'b1;
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(80);
  if (!wr[0][w % SEQ_MOD].owned) fail("commit head not owned");
  r = rd_tail[1];
  put_read(1, a);
  wait_cycles(3 * YIELD_LIMIT);
  if (wr[0][w % SEQ_MOD].rel_reqs != 0) fail("commit head yielded to a read");
  if (rd[1][r % RD_LINES].st == RD_DONE) fail("read served while the commit head owned its line");
  ord_stop[0] = 1'b0;
  drain(4000);
  if (wr[0][w % SEQ_MOD].owned_count != 1) fail("commit head lost its line");
endtask

// inbound snoops to owned lines and to idle lines at once queue their answers; a released write
// snoops again only after its RELEASED has been sent
task automatic t_release_order();
  line_addr_t head;
  int tags[8];
  head = line_of(380);
  fab_hold      = 1'b1;
  fab_hold_addr = head;
  put_write(0, head, rand_strb(0), rand_line());
  for (int k = 0; k < 4; k++) put_write(0, line_of(381 + k), rand_strb(k % 3 == 0), rand_line());
  wait_cycles(100);
  for (int k = 0; k < 8; k++) agent_snoop(line_of(381 + (k % 2) * 4 + k / 2), ISNP_READ);
  for (int k = 0; k < 8; k++) tags[k] = last_tag(line_of(381 + k));
  for (int k = 0; k < 8; k++) wait_until_answered(tags[k], 200);
  wait_cycles(150);
  for (int k = 0; k < 8; k++) begin
    line_addr_t a;
    a = line_of(381 + k);
    if (k >= 4) begin
      if (ins[tags[k]].resp != IRESP_MISS) fail("idle line: MISS");
      continue;
    end
    if (ins[tags[k]].resp != IRESP_RELEASED) fail("owned write: RELEASED");
    if (osnp_hs[a].size() != 2) fail("released write did not snoop once more");
    if (osnp_hs[a][1] <= ins[tags[k]].t_resp) fail("released write snooped ahead of its RELEASED");
  end
  fab_hold = 1'b0;
  drain(4000);
endtask

// a write that yields to a late read passes its hold to it, so the read skips its SR and the
// write takes the line back by handover. with a CPU line held, the refresh reaches memory first
task automatic t_yield_skip();
  line_addr_t a;
  int w;
  int r;
  int n0;
  ord_stop[0] = 1'b1;
  put_write(0, line_of(400), rand_strb(0), rand_line());
  for (int k = 0; k < 2; k++) begin
    a = line_of(401 + k);
    if (k == 1) begin
      touch(a);
      cpu_st[a] = CPU_M;
      set_exp(a, rand_line(), '0);
    end
    w = wr_tail[0];
    put_write(0, a, rand_strb(0), rand_line());
    wait_cycles(60);
    if (!wr[0][w % SEQ_MOD].owned) fail("write behind the commit head not owned");
    n0 = osnp_count[a];
    r = rd_tail[1];
    put_read(1, a);
    while (rd[1][r % RD_LINES].st != RD_DONE) begin
      @(posedge clk);
      if (cyc - rd[1][r % RD_LINES].t_issue > 400 + YIELD_LIMIT) fail("late read not served");
    end
    wait_cycles(100);
    if (osnp_count[a] != n0) fail("line snooped again after the yield to a passed read");
    if (wr[0][w % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield once");
    if (wr[0][w % SEQ_MOD].owned_count != 2) fail("yielded write not owned again");
  end
  ord_stop[0] = 1'b0;
  drain(4000);
endtask

// on a held line a read ahead of its ordering point is passed over while another request can be
// elected, and it snoops when it is elected alone, which ends the hold
task automatic t_yield_skip_ahead();
  line_addr_t a;
  line_addr_t b;
  int w;
  int r1;
  int r2;
  int n0;
  ord_stop[0] = 1'b1;
  ord_stop[2] = 1'b1;
  a = line_of(410);
  put_write(0, line_of(411), rand_strb(0), rand_line());
  put_write(2, line_of(412), rand_strb(0), rand_line());
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(60);
  if (!wr[0][w % SEQ_MOD].owned) fail("write behind the commit head not owned");
  n0 = osnp_count[a];
  // the read of port 2 is older and ordered behind its stopped head
  r2 = rd_tail[2];
  put_read(2, a);
  wait_cycles(10);
  r1 = rd_tail[1];
  put_read(1, a);
  while (rd[1][r1 % RD_LINES].st != RD_DONE) begin
    @(posedge clk);
    if (cyc - rd[1][r1 % RD_LINES].t_issue > 400 + YIELD_LIMIT) fail("late read not served");
  end
  wait_cycles(150);
  if (wr[0][w % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield once");
  if (wr[0][w % SEQ_MOD].owned_count != 2) fail("yielded write not owned again ahead of the read");
  if (osnp_count[a] != n0) fail("line snooped while a read ahead of its ordering point waited");
  ord_stop[0] = 1'b0;
  ord_stop[2] = 1'b0;
  drain(4000);
  if (osnp_count[a] != n0) fail("line snooped again");

  // the freed write leaves only the read ahead of its ordering point, which snoops
  b = line_of(413);
  ord_stop[0] = 1'b1;
  ord_stop[2] = 1'b1;
  put_write(2, line_of(414), rand_strb(0), rand_line());
  w = wr_tail[0];
  put_write(0, b, rand_strb(0), rand_line());
  wait_cycles(60);
  if (!wr[0][w % SEQ_MOD].owned) fail("commit head not owned");
  n0 = osnp_count[b];
  r2 = rd_tail[2];
  put_read(2, b);
  wait_cycles(20);
  ord_stop[0] = 1'b0;
  wait_cycles(150);
  if (osnp_count[b] != n0 + 1) fail("read ahead of its ordering point elected alone did not snoop");
  ord_stop[2] = 1'b0;
  drain(4000);
endtask

// a write that yields to a commit head passes the line to it by handover, and takes it back the
// same way once the head is freed
task automatic t_yield_to_head();
  line_addr_t a;
  int w;
  int h;
  int n0;
  ord_stop[0] = 1'b1;
  a = line_of(420);
  put_write(0, line_of(421), rand_strb(0), rand_line());
  w = wr_tail[0];
  put_write(0, a, rand_strb(0), rand_line());
  wait_cycles(60);
  if (!wr[0][w % SEQ_MOD].owned) fail("write behind the commit head not owned");
  n0 = osnp_count[a];
  h = wr_tail[1];
  put_write(1, a, rand_strb(1), rand_line());
  wait_cycles(200);
  if (!wr[1][h % SEQ_MOD].cpl) fail("commit head of port 1 not served");
  if (wr[0][w % SEQ_MOD].rel_reqs != 1) fail("owned write did not yield once to the commit head");
  if (wr[0][w % SEQ_MOD].owned_count != 2) fail("yielded write not owned again");
  if (osnp_count[a] != n0) fail("yield to a commit head cost a snoop");
  ord_stop[0] = 1'b0;
  drain(4000);
endtask

// an inbound snoop that reaches the slice before the holding write's B stops the handover, so the
// next write issues SI or SRI after the answer. the snoop arrives at every offset around the B.
// a snoop to another line stops nothing
task automatic t_handover_queued();
  int early_count;
  int late_count;
  early_count = 0;
  late_count = 0;
  for (int d = 0; d <= 14; d++) begin
    line_addr_t a;
    int w1;
    int w2;
    int t;
    int t_b;
    a = line_of(430 + d);
    touch(a);
    w1 = wr_tail[0];
    mem_w_pct = 0;
    put_write(0, a, rand_strb(0), rand_line());
    w2 = wr_tail[0];
    put_write(0, a, rand_strb(0), rand_line());
    while (!wr[0][w1 % SEQ_MOD].committed) @(posedge clk);
    wait_cycles(20);
    mem_w_pct = 100;
    wait_cycles(d);
    agent_snoop(a, ISNP_READ);
    t = last_tag(a);
    wait_until_answered(t, 200);
    drain(4000);
    if (mem_b_hs[a].size() != 2) fail("memory writes of a two-write chain");
    t_b = mem_b_hs[a][0];
    if (trace) $display("offset %0d: snoop at %0d, B at %0d, snoops %0d", d, ins[t].t_sent, t_b, osnp_count[a]);
    if (ins[t].t_sent < t_b) begin
      early_count++;
      if (osnp_count[a] != 2) fail("write took the line by handover while an inbound snoop to it was in the slice");
      if (osnp_hs[a][1] <= ins[t].t_resp) fail("second write snooped ahead of the inbound answer");
      if (wr[0][w2 % SEQ_MOD].owned_count != 1) fail("second write owned before its own snoop");
    end else begin
      late_count++;
      if (osnp_count[a] == 2) begin
        if (osnp_hs[a][1] <= ins[t].t_resp) fail("second write snooped ahead of the inbound answer");
      end else if (osnp_count[a] == 1) begin
        if (ins[t].resp != IRESP_RELEASED) fail("line held by a handover answered MISS");
      end else begin
        fail("snoops of a two-write chain");
      end
    end
  end
  if (early_count == 0 || late_count == 0) fail("inbound snoops did not arrive on both sides of the B");

  // an inbound snoop to another line, waiting on its outbound snoop, leaves the handover alone
  begin
    line_addr_t a;
    line_addr_t b;
    int w1;
    int w2;
    int t;
    a = line_of(446);
    b = line_of(447);
    touch(a);
    fab_hold      = 1'b1;
    fab_hold_addr = b;
    put_write(2, b, rand_strb(0), rand_line());
    mem_w_pct = 0;
    w1 = wr_tail[0];
    put_write(0, a, rand_strb(0), rand_line());
    w2 = wr_tail[0];
    put_write(0, a, rand_strb(0), rand_line());
    while (!wr[0][w1 % SEQ_MOD].committed) @(posedge clk);
    wait_cycles(20);
    agent_snoop(b, ISNP_READ);
    t = last_tag(b);
    wait_cycles(5);
    mem_w_pct = 100;
    wait_cycles(30);
    fab_hold = 1'b0;
    wait_until_answered(t, 200);
    drain(4000);
    if (mem_b_hs[a].size() == 0 || ins[t].t_resp <= mem_b_hs[a][0] + 10) fail("inbound snoop to the other line answered before the handover");
    if (osnp_count[a] != 1) fail("inbound snoop to another line stopped a handover");
    if (wr[0][w2 % SEQ_MOD].owned_count != 1) fail("second write not owned once by handover");
  end
endtask

// a read to an idle line takes the fast snoop path in every cycle around a handover on another
// line, and issues exactly one SR
task automatic t_handover_fast_read();
  for (int d = 0; d <= 20; d++) begin
    line_addr_t a;
    line_addr_t b;
    int r;
    a = line_of(450 + 2 * d);
    b = line_of(451 + 2 * d);
    touch(a);
    touch(b);
    mem_w_pct = 0;
    put_write(0, a, rand_strb(0), rand_line());
    put_write(0, a, rand_strb(1), rand_line());
    wait_cycles(60);
    mem_w_pct = 100;
    wait_cycles(d);
    r = rd_tail[1];
    put_read(1, b);
    drain(4000);
    if (osnp_count[a] != 1) fail("write chain did not cost one snoop");
    if (osnp_count[b] != 1) fail("read to an idle line did not issue exactly one SR");
    if (rd[1][r % RD_LINES].st != RD_DONE) fail("read not returned");
  end
endtask

// a read fetched ahead of its ordering point is fetched again when a write gains its line, also
// when the write's snoop is answered while every write tracker is busy and reads are admitted
task automatic t_seen_full();
  line_addr_t a;
  int x;
  int w;
  int r;
  a = line_of(500);
  touch(a);

  // write tracker 0 is freed again for the write of the line
  x = wr_tail[3];
  put_write(3, line_of(501), rand_strb(0), rand_line());
  wait_cycles(10);
  ord_stop[0] = 1'b1;
  put_write(0, line_of(502), rand_strb(0), rand_line());
  wait_cycles(20);
  r = rd_tail[0];
  put_read(0, a);
  wait_cycles(150);
  if (!wr[3][x % SEQ_MOD].cpl) fail("first write not completed");
  if (osnp_count[a] != 1 || osnp_out[a] != 0) fail("read ahead of its ordering point not fetched");

  // the write's SI waits while the other write trackers fill up
  fab_hold      = 1'b1;
  fab_hold_addr = a;
  w = wr_tail[1];
  put_write(1, a, rand_strb(1), rand_line());
  wait_cycles(30);
  ord_stop[2] = 1'b1;
  ord_stop[3] = 1'b1;
  for (int k = 0; k < 2; k++) begin
    put_write(0, line_of(503 + k), rand_strb(0), rand_line());
    put_write(2, line_of(505 + k), rand_strb(0), rand_line());
    put_write(3, line_of(507 + k), rand_strb(0), rand_line());
  end
  wait_cycles(60);
  for (int k = 0; k < 4; k++) put_read(k == 0 ? 1 : k, line_of(510 + k));
  wait_cycles(60);
  fab_hold = 1'b0;
  wait_cycles(100);
  if (!wr[1][w % SEQ_MOD].owned) fail("write of the line not owned");
  if (wr[1][w % SEQ_MOD].trk != trk_idx_t'(RD_TRK)) fail("write of the line not placed in write tracker 0");
  ord_stop[0] = 1'b0;
  ord_stop[2] = 1'b0;
  ord_stop[3] = 1'b0;
  drain(4000);
  if (rd[0][r % RD_LINES].refetches == 0) fail("read ahead of its ordering point not fetched again after a write gained its line");
endtask

// an answer that waits for a write-back goes out within its bound of the data handshake while
// inbound snoops to idle lines arrive in every cycle, each of them answered MISS
task automatic t_isnp_miss_stream();
  for (int stream = 0; stream < 2; stream++) begin
    line_addr_t a;
    int w;
    int t;
    int late;
    a = line_of(460 + stream);
    touch(a);
    isnp_lim  = 400;
    mem_w_pct = 0;
    w = wr_tail[1];
    put_write(1, a, rand_strb(0), rand_line());
    while (!wr[1][w % SEQ_MOD].committed) @(posedge clk);
    wait_cycles(20);
    agent_snoop(a, ISNP_READ);
    t = last_tag(a);
    wait_cycles(30);
    if (!ins[t].busy) fail("committed write answered before its write-back");
    if (stream == 1) begin
      for (int k = 0; k < 200; k++)
        agent_snoop(line_of(600 + k), k % 2 == 0 ? ISNP_READ : ISNP_INVALIDATE);
      wait_cycles(60);
    end
    mem_w_pct = 100;
    wait_until_answered(t, 300);
    late = ins[t].t_resp - last_w_cyc[a];
    $display("answer %0d cycles after the write's data handshake, %0s", late,
             stream == 1 ? "inbound snoops arriving in every cycle" : "no other inbound snoop");
    if (ins[t].resp != IRESP_RELEASED) fail("committed write: RELEASED");
    if (late > ANS_AFTER_WHS) fail("answer held back by inbound snoops answered MISS");
    drain(4000);
    isnp_lim = 64;
  end
endtask

task automatic run_test();
  case (test)
    "basic":     t_basic();
    "rd_idle":   t_rd_idle();
    "same_line": t_same_line();
    "caps":      t_caps();
    "insnp":     t_insnp();
    "yield":     t_yield();
    "random":    t_random();
    "races":     t_races();
    "rate":      t_rate();
    "read_rate": t_read_rate();
    "fail_free": t_fail_free();
    "release_count": t_release_count();
    "stale_own": t_stale_own();
    "elect_age": t_elect_age();
    "yield_read": t_yield_read();
    "no_yield_ahead": t_no_yield_ahead();
    "no_ping_pong": t_no_ping_pong();
    "stale_poison_fatal": t_stale_poison_fatal();
    "handover_chain": t_handover_chain();
    "handover_agent": t_handover_agent();
    "handover_none": t_handover_none();
    "elect_late": t_elect_late();
    "head_keeps": t_head_keeps();
    "release_order": t_release_order();
    "yield_skip": t_yield_skip();
    "yield_skip_ahead": t_yield_skip_ahead();
    "yield_to_head": t_yield_to_head();
    "handover_queued": t_handover_queued();
    "handover_fast_read": t_handover_fast_read();
    "seen_full": t_seen_full();
    "perf_refetch": t_perf_refetch();
    "poison_span": t_poison_span();
    "isnp_miss_stream": t_isnp_miss_stream();
    "poison_err_bp": t_poison_err_bp();
    "rbuf_reuse": t_rbuf_reuse();
    "poison_err_pick": t_poison_err_pick();
    "rbuf_mem_with_snoop": t_rbuf_mem_with_snoop();
    "rbuf_same_trk": t_rbuf_same_trk();
    "cpl_b_held": t_cpl_b_held();
    default:     fail("unknown test");
  endcase
endtask

// a poisoned read whose record finds the error channel full waits for room, and a read of
// another port pulled behind it is answered first. both return their line's value and marks.
// the reads that fill the channel come from two other ports, because of the port caps
task automatic t_poison_err_bp();
  localparam int FILL = 5;
  line_mask_t marks;
  int fill_port[FILL];
  int fill_idx[FILL];
  line_addr_t poisoned;
  line_addr_t clean;
  int poisoned_idx;
  int clean_idx;
  int n;

  marks = line_mask_t'(64'h00f0_0000_0000_0001);
  rpoison_counted = 1'b1;
  err_hold = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) pull_hold[p] = 1'b1;
  poisoned = line_of(300 + FILL);
  clean = line_of(301 + FILL);
  for (int k = 0; k <= FILL; k++) begin
    touch(line_of(300 + k));
    set_exp(line_of(300 + k), exp_d[line_of(300 + k)], marks);
    mem_p[line_of(300 + k)] = marks;
  end
  touch(clean);

  // every read fetches its line before any pull. the held poisoned read takes its tracker just
  // ahead of the clean read, so a pick that waits on it would also hold the clean read back
  for (int k = 0; k < FILL; k++) begin
    fill_port[k] = 2 + k % 2;
    fill_idx[k]  = rd_tail[fill_port[k]];
    put_read(fill_port[k], line_of(300 + k));
    n = 0;
    while (rd[fill_port[k]][fill_idx[k]%RD_LINES].st == RD_ISSUED) begin
      @(posedge clk);
      if (++n > 500) fail("poisoned read not placed");
    end
  end
  poisoned_idx = rd_tail[0];
  put_read(0, poisoned);
  n = 0;
  while (rd[0][poisoned_idx%RD_LINES].st == RD_ISSUED) begin
    @(posedge clk);
    if (++n > 500) fail("poisoned read not placed");
  end
  clean_idx = rd_tail[1];
  put_read(1, clean);
  n = 0;
  while (!(rd_holds_data(0, poisoned_idx % RD_LINES) && rd_holds_data(1, clean_idx % RD_LINES))) begin
    @(posedge clk);
    if (++n > 1000) fail("reads did not fetch their lines");
  end
  for (int k = 0; k < FILL; k++) begin
    if (!rd_holds_data(fill_port[k], fill_idx[k] % RD_LINES)) fail("poisoned read did not fetch its line");
  end

  // the first records fill the error channel
  pull_hold[2] = 1'b0;
  pull_hold[3] = 1'b0;
  n = 0;
  for (int k = 0; k < FILL; k++) begin
    while (rd[fill_port[k]][fill_idx[k]%RD_LINES].st != RD_DONE) begin
      @(posedge clk);
      if (++n > 500) fail("first poisoned reads not answered");
    end
  end
  pull_hold[0] = 1'b0;
  n = 0;
  while (rd[0][poisoned_idx%RD_LINES].st != RD_PULLING) begin
    @(posedge clk);
    if (++n > 100) fail("poisoned read not pulled");
  end
  wait_cycles(20);
  if (!dut.u_trk.u_rdret.err_full) fail("error record queue not full");
  if (rd[0][poisoned_idx%RD_LINES].st == RD_DONE) fail("poisoned read answered without room for its record");

  // the clean read passes the waiting poisoned read
  pull_hold[1] = 1'b0;
  n = 0;
  while (rd[1][clean_idx%RD_LINES].st != RD_DONE) begin
    @(posedge clk);
    if (++n > 100) fail("clean read waited behind a poisoned read held by the error channel");
  end
  wait_cycles(50);
  if (rd[0][poisoned_idx%RD_LINES].st == RD_DONE) fail("poisoned read answered without room for its record");
  if (rpoison_count[0] != 0 || rpoison_count[1] != 0) fail("record taken from a stalled channel");

  // room again: the held read and every record come through
  err_hold = 1'b0;
  drain(2000);
  if (rpoison_count[0] != FILL + 1 || rpoison_count[1] != 0)
    fail($sformatf("%0d RPOISON records, %0d expected", rpoison_count[0] + rpoison_count[1], FILL + 1));
  if (rd_err_count != 0) fail("poisoned read failed under the forward policy");
  check_memory();
endtask

// reads of lines that the cpu holds modified fill every read tracker, their MODIFIED answers come
// back in consecutive cycles, and non-snooped reads with a fast memory wait for the trackers that
// the answered reads free. every read must return its own line's value
task automatic t_rbuf_reuse();
  int n_mod;
  int b_mod;
  int longest;
  int run;
  spec = 0;
  mem_rlat = 1;
  n_mod = RD_TRK;
  for (int k = 0; k < n_mod; k++) begin
    line_addr_t a;
    a = line_of(2000 + k);
    touch(a);
    cpu_st[a] = CPU_M;
    set_exp(a, rand_line(), '0);
  end
  fab_hold_all = 1'b1;
  for (int k = 0; k < n_mod; k++) put_read(k % NUM_PORTS, line_of(2000 + k));
  while (!(rq_q[0].size() == 0 && rq_q[1].size() == 0 && rq_q[2].size() == 0 &&
           rq_q[3].size() == 0 && fab_q.size() == n_mod)) begin
    @(posedge clk);
    if (cyc > 20000) fail("reads of the modified lines not snooped");
  end
  // later reads: lines that the cpu holds modified too, or non-snooped lines
  b_mod = 0;
  void'($value$plusargs("b_mod=%d", b_mod));
  for (int k = 0; k < 48; k++) begin
    if (b_mod != 0) begin
      line_addr_t a;
      a = line_of(3000 + k);
      touch(a);
      cpu_st[a] = CPU_M;
      set_exp(a, rand_line(), '0);
      put_read(k % NUM_PORTS, a);
    end else begin
      put_read(k % NUM_PORTS, ns_line_of(k));
    end
  end
  wait_cycles(20);
  fab_hold_all = 1'b0;
  longest = 0;
  run = 0;
  for (int c = 0; c < 400; c++) begin
    @(posedge clk);
    if (dut.u_own.u_buf.rbuf_first && !dut.u_own.u_buf.pd_empty && dut.u_own.u_buf.pd_read) run++;
    else run = 0;
    if (run > longest) longest = run;
  end
  $display("longest run of answers held behind refresh writes: %0d cycles", longest);
  drain(20000);
endtask

// two poisoned reads pulled back to back when the error channel has room for one record. the
// second is picked in the cycle the first takes the last place, and a clean read pulled after
// them must not wait for the channel
task automatic t_poison_err_pick();
  localparam int FILL = 4;
  line_mask_t marks;
  int fill_port[FILL];
  int fill_idx[FILL];
  line_addr_t pois[2];
  line_addr_t clean;
  int pois_idx[2];
  int clean_idx;
  int n;

  marks = line_mask_t'(64'h00f0_0000_0000_0001);
  rpoison_counted = 1'b1;
  err_hold = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) pull_hold[p] = 1'b1;
  for (int k = 0; k < FILL + 2; k++) begin
    touch(line_of(300 + k));
    set_exp(line_of(300 + k), exp_d[line_of(300 + k)], marks);
    mem_p[line_of(300 + k)] = marks;
  end
  pois[0] = line_of(300 + FILL);
  pois[1] = line_of(301 + FILL);
  clean = line_of(310);
  touch(clean);
  for (int k = 0; k < FILL; k++) begin
    fill_port[k] = 2 + k % 2;
    fill_idx[k]  = rd_tail[fill_port[k]];
    put_read(fill_port[k], line_of(300 + k));
  end
  for (int j = 0; j < 2; j++) begin
    pois_idx[j] = rd_tail[0];
    put_read(0, pois[j]);
  end
  clean_idx = rd_tail[1];
  put_read(1, clean);
  n = 0;
  while (!(rd_holds_data(0, pois_idx[0]) && rd_holds_data(0, pois_idx[1]) &&
           rd_holds_data(1, clean_idx) && rd_holds_data(2, fill_idx[0]) &&
           rd_holds_data(3, fill_idx[1]) && rd_holds_data(2, fill_idx[2]) &&
           rd_holds_data(3, fill_idx[3]))) begin
    @(posedge clk);
    if (++n > 2000) fail("reads did not fetch their lines");
  end

  // the first records take all but one place of the channel
  pull_hold[2] = 1'b0;
  pull_hold[3] = 1'b0;
  n = 0;
  for (int k = 0; k < FILL; k++) begin
    while (rd[fill_port[k]][fill_idx[k]].st != RD_DONE) begin
      @(posedge clk);
      if (++n > 500) fail("first poisoned reads not answered");
    end
  end
  wait_cycles(10);
  if (dut.u_trk.u_rdret.err_full) fail("error channel full before the two poisoned reads");

  // both poisoned reads pulled back to back, then the clean read
  pull_hold[0] = 1'b0;
  n = 0;
  while (rd[0][pois_idx[1]].st != RD_PULLING || rd[0][pois_idx[1]].t_pull < 0) begin
    @(posedge clk);
    if (++n > 100) fail("poisoned reads not pulled");
  end
  wait_cycles(10);
  pull_hold[1] = 1'b0;
  n = 0;
  while (rd[1][clean_idx].st != RD_DONE) begin
    @(posedge clk);
    if (++n > 100) begin
      fail("clean read waited behind a poisoned read held by the error channel");
    end
  end
  err_hold = 1'b0;
  drain(2000);
endtask

// distinct lines read one per cycle with speculation, three of every four held modified by the
// cpu and the fourth missing everywhere. with the memory data of a read ahead of its snoop answer,
// memory data of unanswered reads and snoop data of answered ones reach the read buffer in the
// same cycles, and neither may be lost. latencies come from the row's knobs
task automatic t_rbuf_mem_with_snoop();
  int reads;
  int issued;
  int n;
  int together;
  int sr_open[int];
  int sr_hs[int];
  int ar_hs[int];
  int snp_min;
  int snp_max;
  int mem_min;
  int mem_max;
  int sr_first;
  int sr_last;
  line_addr_t a;

  reads = RD_TRK;
  void'($value$plusargs("reads=%d", reads));
  spec = 1;
  for (int k = 0; k < reads; k++) begin
    a = line_of(6000 + k);
    touch(a);
    if (k % 4 != 3) begin
      cpu_st[a] = CPU_M;
      set_exp(a, rand_line(), '0);
    end
  end

  // issue and watch the pins until every read is answered
  issued = 0;
  together = 0;
  snp_min = 1 << 30;
  snp_max = 0;
  mem_min = 1 << 30;
  mem_max = 0;
  sr_first = -1;
  sr_last = -1;
  n = 0;
  while (issued < reads || !all_done()) begin
    if (issued < reads) begin
      put_read(issued % NUM_PORTS, line_of(6000 + issued));
      issued++;
    end
    @(posedge clk);
    if (++n > 40000) break;

    if (cresp_valid) begin
      int lat;
      lat = cyc - sr_hs[int'(cresp.tag.trk)];
      if (lat < snp_min) snp_min = lat;
      if (lat > snp_max) snp_max = lat;
      sr_open[int'(cresp.tag.trk)] = 0;
    end
    if (m_rvalid && m_rready) begin
      int lat;
      lat = cyc - ar_hs[int'(m_rid)];
      if (lat < mem_min) mem_min = lat;
      if (lat > mem_max) mem_max = lat;
      if (sdata_valid && sr_open.exists(int'(m_rid)) && sr_open[int'(m_rid)] != 0) together++;
    end
    if (m_arvalid && m_arready) ar_hs[int'(m_arid)] = cyc;
    if (osnp_valid && osnp_ready) begin
      if (sr_first < 0) sr_first = cyc;
      sr_last = cyc;
      sr_hs[int'(osnp.tag.trk)] = cyc;
      sr_open[int'(osnp.tag.trk)] = 1;
    end
  end
  drain(2000);

  $display("reads %0d: SR handshakes from cycle %0d to %0d", reads, sr_first, sr_last);
  $display("reads %0d: snoop answers %0d to %0d cycles after SR, memory data %0d to %0d cycles after AR",
           reads, snp_min, snp_max, mem_min, mem_max);
  $display("cycles with memory data of an unanswered read and snoop data together: %0d", together);
  if (rd_err_count != 0) fail("read failed");
  if (together == 0) fail("memory data of an unanswered read never met snoop data");
endtask

// reads of lines that the cpu holds modified, with the speculative read, and a fixed memory
// latency set by the row against a fixed snoop latency, so the memory data of every tracker reaches
// the own unit at one offset from its MODIFIED line. the keep decision takes one cycle, and the
// rows cover memory data two cycles before to one cycle after the MODIFIED line, where the bank
// flag and the keep rule meet. every read and refresh must carry the cpu line
task automatic t_rbuf_same_trk();
  int reads;
  int offset;
  int issued;
  int n;
  int mem_cyc[int];
  int mod_cyc[int];
  int offset_seen[int];
  int t;

  reads = RD_TRK;
  offset = 0;
  void'($value$plusargs("reads=%d", reads));
  void'($value$plusargs("offset=%d", offset));
  spec = 1;
  for (int k = 0; k < reads; k++) begin
    line_addr_t a;
    a = line_of(7000 + k);
    touch(a);
    cpu_st[a] = CPU_M;
    set_exp(a, rand_line(), '0);
  end

  issued = 0;
  n = 0;
  while (issued < reads || !all_done()) begin
    if (issued < reads) begin
      put_read(issued % NUM_PORTS, line_of(7000 + issued));
      issued++;
    end
    @(posedge clk);
    if (++n > 40000) break;

    // memory data and MODIFIED lines of read trackers at the own unit
    if (dut.u_own.u_buf.i_mrd_rsp_valid && dut.u_own.u_buf.i_mrd_rsp.trk < trk_idx_t'(RD_TRK)) begin
      t = int'(dut.u_own.u_buf.i_mrd_rsp.trk);
      mem_cyc[t] = cyc;
      if (mod_cyc.exists(t)) begin
        offset_seen[cyc - mod_cyc[t]]++;
        mod_cyc.delete(t);
        mem_cyc.delete(t);
      end
    end
    if (dut.u_own.u_buf.i_snp_rsp_valid && dut.u_own.u_buf.i_snp_rsp.kind == SRES_MODIFIED &&
        dut.u_own.u_buf.i_snp_rsp.trk < trk_idx_t'(RD_TRK)) begin
      t = int'(dut.u_own.u_buf.i_snp_rsp.trk);
      mod_cyc[t] = cyc;
      if (mem_cyc.exists(t)) begin
        offset_seen[mem_cyc[t] - cyc]++;
        mod_cyc.delete(t);
        mem_cyc.delete(t);
      end
    end
  end
  drain(2000);

  foreach (offset_seen[d]) begin
    $display("memory data %0d cycles after the MODIFIED line of its tracker: %0d reads", d,
             offset_seen[d]);
  end
  if (rd_err_count != 0) fail("read failed");
  if (!offset_seen.exists(offset)) fail("memory data never reached the row's offset");
endtask

// the home node takes every write-back at once and keeps its response back. each port has fewer
// lines outstanding than its ordering window, but together they write back more lines than the
// write completion queue of the slice holds before the first response. every completion must
// still reach its port with its own sequence number once the responses return
task automatic t_cpl_b_held();
  localparam int PORTS = 3;
  localparam int PER_PORT = 90;
  int peak;
  int used;
  int stable;
  int last_mw;
  logic [$bits(dut.u_own.u_cpl.wr_ptr_r)-1:0] held;
  b_hold = 1'b1;
  for (int k = 0; k < PER_PORT; k++) begin
    for (int p = 0; p < PORTS; p++) put_write(p, line_of(4000 + k * PORTS + p), '1, rand_line());
  end
  peak = 0;
  stable = 0;
  last_mw = -1;
  while (stable < 200) begin
    @(posedge clk);
    held = dut.u_own.u_cpl.wr_ptr_r - dut.u_own.u_cpl.rd_ptr_r;
    used = int'(held);
    if (used > peak) peak = used;
    if (mw_count == last_mw) stable++;
    else stable = 0;
    last_mw = mw_count;
    if (cyc > 20000) fail("write-backs did not settle");
  end
  $display("write-backs taken with every response held: %0d, completion queue peak %0d of %0d",
           mw_count, peak, WCPL_DEPTH);
  if (peak > WCPL_DEPTH) fail("write completion queue held more entries than its depth");
  b_hold = 1'b0;
  drain(40000);
endtask
