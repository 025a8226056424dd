  // a read fetched again at most once, after its ordering point, and never once it has failed

  localparam int CODE_TIMEOUT = 7;
  localparam int COUNTER_REFETCH = 25;

  typedef struct {
    int     port;
    int     id;
    int     resp;
    longint t;
  } refetch_beat_t;

  // R handshakes of every port, and the memory reads of every slice by line: AR and R cycles,
  // recorded in the refetch tests only
  bit     refetch_watch = 1'b0;
  refetch_beat_t refetch_beats[$];
  longint refetch_ar_times[longint][$];
  longint refetch_r_times[longint][$];
  longint refetch_open_line[NSLICE][256];
  bit     refetch_open[NSLICE][256];
  int     refetch_arid_reuse;
  // records read back, keyed by code and byte address
  int     refetch_records[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NSLICE; s++)
        for (int id = 0; id < 256; id++) refetch_open[s][id] = 1'b0;
    end else if (refetch_watch) begin
      for (int p = 0; p < NPORT; p++)
        if (s_rvalid[p] && s_rready[p])
          refetch_beats.push_back('{p, int'(s_rid[p]), int'(s_rresp[p]), cycle});

      // a read returned in the cycle of a new AR with its ARID is no longer outstanding
      for (int s = 0; s < NSLICE; s++) begin
        if (m_rvalid[s] && m_rready[s] && refetch_open[s][m_rid[s]]) begin
          refetch_open[s][m_rid[s]] = 1'b0;
          refetch_r_times[refetch_open_line[s][m_rid[s]]].push_back(cycle);
        end
        if (m_arvalid[s] && m_arready[s]) begin
          automatic longint line = longint'(m_araddr[s]) >> 6;
          if (refetch_open[s][m_arid[s]]) begin
            refetch_arid_reuse++;
            $display("%0d slice %0d: memory AR of line %h with ARID %0d while the read of line %h with that ARID is outstanding",
                     cycle, s, line, m_arid[s], refetch_open_line[s][m_arid[s]]);
          end
          refetch_open[s][m_arid[s]] = 1'b1;
          refetch_open_line[s][m_arid[s]] = line;
          refetch_ar_times[line].push_back(cycle);
        end
      end
    end
  end

  function automatic int refetch_ars(longint x);
    return refetch_ar_times.exists(x) ? refetch_ar_times[x].size() : 0;
  endfunction

  function automatic int refetch_record_count(int code, longint x);
    longint key = longint'(code) << 48 | x * 64;
    return refetch_records.exists(key) ? refetch_records[key] : 0;
  endfunction

  function automatic longint refetch_aw_count(int p);
    case (p)
      0: return g_port[0].u_master.aw_count;
      1: return g_port[1].u_master.aw_count;
      2: return g_port[2].u_master.aw_count;
      default: return g_port[3].u_master.aw_count;
    endcase
  endfunction

  // RREADY of one port held low in every cycle, or back to high
  function automatic void refetch_rready_low(int p, bit low);
    case (p)
      0: g_port[0].u_master.r_stall = low ? 100 : 0;
      1: g_port[1].u_master.r_stall = low ? 100 : 0;
      2: g_port[2].u_master.r_stall = low ? 100 : 0;
      default: g_port[3].u_master.r_stall = low ? 100 : 0;
    endcase
  endfunction

  function automatic void refetch_mem_latency(int s, int latency);
    case (s)
      0: g_slice[0].u_mem.rd_latency = latency;
      1: g_slice[1].u_mem.rd_latency = latency;
      2: g_slice[2].u_mem.rd_latency = latency;
      default: g_slice[3].u_mem.rd_latency = latency;
    endcase
  endfunction

  // an older write of port p whose AW has been accepted and whose W beats are held back, so it
  // cannot be owned and every later read of the port keeps its ordering point ahead
  task automatic refetch_hold_write(int p, int id, longint line);
    longint n = refetch_aw_count(p);
    longint t0 = cycle;
    w_stop(p, w_beats(p));
    dev(p, mkreq(1, id, line * 64, 0, 6, 1));
    while (refetch_aw_count(p) == n) begin
      @(posedge clk);
      if (cycle - t0 > 200) fail($sformatf("port %0d: the held write's AW was not accepted", p));
    end
  endtask

  task automatic refetch_release_write(int p);
    w_stop(p, -1);
  endtask

  // an inbound INVALIDATE that no agent asked for. the model counts it as a READ, which only
  // keeps its record of the bridge as a reader of the line, so later stores still invalidate
  task automatic refetch_invalidate(longint x, output bit sent);
    int resp;
    bit ok;
    sent = 1'b0;
    if (m_isnp_probe(x) == 0) return;
    u_fabric.inbound(x, 1'b1, resp, ok);
    sent = ok;
  endtask

  // every record goes to both of the model's record checks and is counted here
  task automatic refetch_drain();
    bit found;
    int info;
    longint addr;
    forever begin
      log_take(found, info, addr);
      if (!found) break;
      $display("%0d record %h address %h", cycle, info, addr);
      u_fabric.record_seen(info, addr);
      if (refetch_records.exists(longint'(info[3:0]) << 48 | addr))
        refetch_records[longint'(info[3:0]) << 48 | addr]++;
      else
        refetch_records[longint'(info[3:0]) << 48 | addr] = 1;
    end
  endtask

  // the one beat of a single-line read of port p with this ID accepted since t0
  task automatic refetch_expect_return(int p, int id, longint t0, int want, string what,
                                       output longint t_beat);
    int n = 0;
    int resp = -1;
    t_beat = -1;
    foreach (refetch_beats[i])
      if (refetch_beats[i].port == p && refetch_beats[i].id == id && refetch_beats[i].t >= t0) begin
        n++;
        resp = refetch_beats[i].resp;
        t_beat = refetch_beats[i].t;
      end
    if (n != 1) fail($sformatf("%s: %0d R beats for the read, expected 1", what, n));
    if (resp != want)
      fail($sformatf("%s: the read returned RRESP %0d at cycle %0d, expected %0d", what, resp,
                     t_beat, want));
  endtask

  task automatic refetch_finish();
    repeat (300) @(posedge clk);
    refetch_drain();
    if (refetch_arid_reuse > 0)
      fail($sformatf("%0d memory ARs reused an outstanding ARID", refetch_arid_reuse));
    fab_check();
    log_final();
    bound_report();
    pass();
  endtask

  // port 0's read of x, behind its own write of h held without W beats, gets no answer to its SR
  // at T = 64. variant 0: an agent store to x 500 cycles after the SR, inside the quarantine, and
  // the held write goes 1,200 cycles after the SR. variant 1: the store 1,100 cycles after the SR,
  // once the quarantine has ended, and the write 1,150 cycles after it. variant 2: the held write
  // is to x, and it gains x once its beats go 1,100 cycles after the SR
  task automatic refetch_timeout_case(int variant);
    longint x = slice_line(coh_line(31000 + 64 * variant), 1, 0);
    longint h = variant == 2 ? x : slice_line(coh_line(31000 + 64 * variant), 2, 0);
    int id = 1 + variant;
    string what = $sformatf("timeout, variant %0d, line %h", variant, x);
    longint sr0 = srs_of(x);
    longint snoops0 = snoops_of(x);
    int ars0 = refetch_ars(x);
    int records0 = refetch_record_count(CODE_TIMEOUT, x);
    int answers0 = answers_of(x);
    longint refetch0, refetch1;
    longint t0, t_sr, t_release, t_beat;
    read_counter(COUNTER_REFETCH, refetch0);
    t0 = cycle;
    refetch_hold_write(0, 0, h);
    u_fabric.inject(F_MISSING, x, 0, 1);
    dev(0, mkreq(0, id, x * 64, 0, 6, 1));
    wait_snoop(x, snoops0, "the read's SR");
    t_sr = last_snoop(x);
    fork
      if (variant != 2) begin
        wait_until(t_sr + (variant == 0 ? 500 : 1100));
        u_fabric.agent_op(variant, x, OP_STORE);
      end
      begin
        wait_until(t_sr + (variant == 0 ? 1200 : variant == 1 ? 1150 : 1100));
        // a store sent inside the quarantine is answered only after it, so the write waits
        while (variant != 2 && answers_of(x) == answers0) @(posedge clk);
        t_release = cycle;
        refetch_release_write(0);
      end
    join
    wait_quiet();
    refetch_expect_return(0, id, t0, 2, what, t_beat);
    if (variant != 2 && answers_of(x) == answers0)
      fail($sformatf("%s: the agent store sent no inbound snoop", what));
    if (variant != 2 && u_fabric.answer_times[x][answers0] > t_beat)
      fail($sformatf("%s: the inbound snoop was answered after the read returned", what));
    if (t_beat < t_release)
      fail($sformatf("%s: the read returned at cycle %0d, before its older write was sent at %0d",
                     what, t_beat, t_release));
    $display("%s: SR at %0d, older write sent at %0d, read returned SLVERR at %0d, %0d SRs, %0d outbound snoops, %0d memory reads of the line",
             what, t_sr, t_release, t_beat, srs_of(x) - sr0, snoops_of(x) - snoops0,
             refetch_ars(x) - ars0);
    if (srs_of(x) - sr0 != 1)
      fail($sformatf("%s: %0d SRs for the failed read, expected 1", what, srs_of(x) - sr0));
    if (refetch_ars(x) - ars0 != 1)
      fail($sformatf("%s: %0d memory reads of the line, expected only the speculative one", what,
                     refetch_ars(x) - ars0));
    if (variant == 2 && snoops_of(x) - snoops0 != 2)
      fail($sformatf("%s: %0d outbound snoops, expected the SR and the write's SI", what,
                     snoops_of(x) - snoops0));
    repeat (100) @(posedge clk);
    refetch_drain();
    if (refetch_record_count(CODE_TIMEOUT, x) - records0 != 1)
      fail($sformatf("%s: %0d TIMEOUT records for the line, expected 1", what,
                     refetch_record_count(CODE_TIMEOUT, x) - records0));
    read_counter(COUNTER_REFETCH, refetch1);
    if (refetch1 != refetch0)
      fail($sformatf("%s: REFETCH counted %0d reads fetched again, expected none", what,
                     refetch1 - refetch0));
    u_fabric.agent_op(5, x, OP_LOAD);
  endtask

  task automatic t_refetch_failed_timeout();
    refetch_watch = 1'b1;
    set_timeout(64);
    for (int variant = 0; variant < 3; variant++) refetch_timeout_case(variant);
    refetch_finish();
  endtask

  // port 0's read of x, behind its own held write of h, has its speculative memory read answered
  // with code (SLVERR 2, DECERR 3), while its SR is answered MISS. variant 0: an agent store to x
  // 250 cycles after the SR, after the error. variant 1: the store 80 cycles after the SR, while
  // the memory read is outstanding. variant 2: the held write is to x and gains x after the error
  task automatic refetch_memory_case(int variant, int code);
    longint x = slice_line(coh_line(32000 + 64 * variant + 16 * code), 1, 0);
    longint h = variant == 2 ? x : slice_line(coh_line(32000 + 64 * variant + 16 * code), 2, 0);
    int id = 1 + variant;
    int record_code = code == 3 ? CODE_MEM_DECERR : CODE_MEM_SLVERR;
    string what = $sformatf("memory %s, variant %0d, line %h", code == 3 ? "DECERR" : "SLVERR",
                            variant, x);
    longint sr0 = srs_of(x);
    longint snoops0 = snoops_of(x);
    int ars0 = refetch_ars(x);
    int records0 = refetch_record_count(record_code, x);
    int answers0 = answers_of(x);
    longint refetch0, refetch1;
    longint t0, t_sr, t_release, t_beat;
    mem_fault_t fault;
    read_counter(COUNTER_REFETCH, refetch0);
    t0 = cycle;
    refetch_hold_write(0, 0, h);
    fault.kind = MEM_READ;
    fault.code = code;
    mem_faults_queued.push_back(fault);
    dev(0, mkreq(0, id, x * 64, 0, 6, 1));
    wait_snoop(x, snoops0, "the read's SR");
    t_sr = last_snoop(x);
    fork
      if (variant != 2) begin
        wait_until(t_sr + (variant == 0 ? 250 : 80));
        u_fabric.agent_op(variant, x, OP_STORE);
      end
      begin
        wait_until(t_sr + (variant == 2 ? 250 : 400));
        t_release = cycle;
        refetch_release_write(0);
      end
    join
    wait_quiet();
    if (mem_faults_queued.size() != 0) fail($sformatf("%s: the memory error was not taken", what));
    refetch_expect_return(0, id, t0, code, what, t_beat);
    if (variant != 2 && answers_of(x) == answers0)
      fail($sformatf("%s: the agent store sent no inbound snoop", what));
    if (variant == 1 && (!refetch_r_times.exists(x) || refetch_r_times[x].size() <= ars0 ||
                         refetch_r_times[x][ars0] < u_fabric.answer_times[x][answers0]))
      fail($sformatf("%s: the inbound snoop was not answered while the memory read was outstanding",
                     what));
    if (t_beat < t_release)
      fail($sformatf("%s: the read returned at cycle %0d, before its older write was sent at %0d",
                     what, t_beat, t_release));
    $display("%s: SR at %0d, older write sent at %0d, read returned RRESP %0d at %0d, %0d SRs, %0d outbound snoops, %0d memory reads of the line",
             what, t_sr, t_release, code, t_beat, srs_of(x) - sr0, snoops_of(x) - snoops0,
             refetch_ars(x) - ars0);
    if (srs_of(x) - sr0 != 1)
      fail($sformatf("%s: %0d SRs for the failed read, expected 1", what, srs_of(x) - sr0));
    if (refetch_ars(x) - ars0 != 1)
      fail($sformatf("%s: %0d memory reads of the line, expected only the failed one", what,
                     refetch_ars(x) - ars0));
    repeat (100) @(posedge clk);
    refetch_drain();
    if (refetch_record_count(record_code, x) - records0 != 1)
      fail($sformatf("%s: %0d records of code %0d for the line, expected 1", what,
                     refetch_record_count(record_code, x) - records0, record_code));
    read_counter(COUNTER_REFETCH, refetch1);
    if (refetch1 != refetch0)
      fail($sformatf("%s: REFETCH counted %0d reads fetched again, expected none", what,
                     refetch1 - refetch0));
    u_fabric.agent_op(5, x, OP_LOAD);
  endtask

  task automatic t_refetch_failed_memory();
    refetch_watch = 1'b1;
    for (int variant = 0; variant < 3; variant++) refetch_memory_case(variant, 2);
    refetch_memory_case(0, 3);
    refetch_finish();
  endtask

  // agent 1 holds x modified. port 0's read of x, behind its own held write of h, gets MODIFIED
  // 40 cycles after its SR while its speculative read takes 900 cycles. agent 2 stores to x 100
  // cycles after the SR, so an inbound INVALIDATE marks the read, and with evict agent 2 writes
  // the line back before the second fetch. the held write goes 200 cycles after the SR
  task automatic refetch_spec_case(bit evict);
    longint x = slice_line(coh_line(33000 + 64 * evict), 1, 0);
    longint h = slice_line(coh_line(33000 + 64 * evict), 2, 0);
    int s = m_slice_of(x);
    int id = 1 + evict;
    string what = $sformatf("speculative read outstanding, line %h kept modified", x);
    longint sr0 = srs_of(x);
    longint snoops0 = snoops_of(x);
    int ars0 = refetch_ars(x);
    int answers0;
    longint refetch0, refetch1;
    longint t0, t_sr, t_release, t_beat, t_first_r, t_second_sr, t_second_ar;
    if (evict) what = $sformatf("speculative read outstanding, line %h written back before the second fetch", x);
    read_counter(COUNTER_REFETCH, refetch0);
    u_fabric.agent_op(1, x, OP_STORE);
    answers0 = answers_of(x);
    t0 = cycle;
    refetch_hold_write(0, 0, h);
    refetch_mem_latency(s, 900);
    dev(0, mkreq(0, id, x * 64, 0, 6, 1));
    wait_snoop(x, snoops0, "the read's SR");
    t_sr = last_snoop(x);
    while (refetch_ars(x) == ars0) begin
      @(posedge clk);
      if (cycle - t_sr > 100) fail($sformatf("%s: no speculative read with the SR", what));
    end
    refetch_mem_latency(s, 160);
    wait_until(t_sr + 100);
    u_fabric.agent_op(2, x, OP_STORE);
    if (answers_of(x) == answers0) fail($sformatf("%s: the agent store sent no inbound snoop", what));
    if (evict) u_fabric.agent_op(2, x, OP_EVICT);
    wait_until(t_sr + 200);
    t_release = cycle;
    refetch_release_write(0);
    wait_quiet();
    refetch_expect_return(0, id, t0, 0, what, t_beat);
    if (srs_of(x) - sr0 != 2)
      fail($sformatf("%s: %0d SRs for the read, expected 2", what, srs_of(x) - sr0));
    if (refetch_ars(x) - ars0 != 2)
      fail($sformatf("%s: %0d memory reads of the line, expected 2", what, refetch_ars(x) - ars0));
    // the second memory read can still be outstanding when a MODIFIED answer has served the read
    if (!refetch_r_times.exists(x) || refetch_r_times[x].size() <= ars0)
      fail($sformatf("%s: the first memory read of the line did not return", what));
    t_first_r = refetch_r_times[x][ars0];
    t_second_ar = refetch_ar_times[x][ars0 + 1];
    t_second_sr = u_fabric.snoop_times[x][snoops0 + 1];
    $display("%s: SR at %0d, MODIFIED expected at +%0d, speculative read back at +%0d, older write sent at +%0d, second SR at +%0d and its memory read at +%0d, read returned at +%0d",
             what, t_sr, u_fabric.snp_latency, t_first_r - t_sr, t_release - t_sr,
             t_second_sr - t_sr, t_second_ar - t_sr, t_beat - t_sr);
    if (t_second_ar < t_first_r)
      fail($sformatf("%s: the second memory read was issued at %0d, before the first returned at %0d",
                     what, t_second_ar, t_first_r));
    if (t_second_sr <= t_release)
      fail($sformatf("%s: the second fetch started at %0d, before the read's ordering point could pass",
                     what, t_second_sr));
    read_counter(COUNTER_REFETCH, refetch1);
    $display("%s: REFETCH counted %0d", what, refetch1 - refetch0);
    if (refetch1 - refetch0 > 1)
      fail($sformatf("%s: REFETCH counted %0d reads fetched again, expected at most one", what,
                     refetch1 - refetch0));
    u_fabric.agent_op(5, x, OP_LOAD);
  endtask

  task automatic t_refetch_spec_drain();
    refetch_watch = 1'b1;
    refetch_spec_case(1'b0);
    refetch_spec_case(1'b1);
    refetch_finish();
  endtask

  // port 0's read of x, behind its own held write of h, is answered MISS and marked by an agent
  // store 200 cycles after its SR. RREADY of port 0 goes low 50 cycles later, and the held write
  // goes 50 cycles after that, so the second fetch starts while the read cannot be returned.
  // RREADY stays low for 1,600 cycles, and every 300 cycles an agent stores to x and writes it
  // back and the fabric sends an INVALIDATE of its own. with writes, port 1 also writes x three
  // times meanwhile
  task automatic refetch_once_case(bit writes);
    longint x = slice_line(coh_line(34000 + 64 * writes), 1, 0);
    longint h = slice_line(coh_line(34000 + 64 * writes), 2, 0);
    int id = 1 + writes;
    string what = $sformatf("RREADY held low, line %h", x);
    longint sr0 = srs_of(x);
    longint snoops0 = snoops_of(x);
    int ars0 = refetch_ars(x);
    int answers0 = answers_of(x);
    int invalidates = 0;
    longint refetch0, refetch1;
    longint t0, t_sr, t_low, t_high, t_release, t_beat;
    longint t_second = -1;
    string second;
    bit sent;
    if (writes) what = $sformatf("RREADY held low with port 1 writing the line, line %h", x);
    read_counter(COUNTER_REFETCH, refetch0);
    t0 = cycle;
    refetch_hold_write(0, 0, h);
    dev(0, mkreq(0, id, x * 64, 0, 6, 1));
    wait_snoop(x, snoops0, "the read's SR");
    t_sr = last_snoop(x);
    wait_until(t_sr + 200);
    u_fabric.agent_op(0, x, OP_STORE);
    if (answers_of(x) == answers0) fail($sformatf("%s: the agent store sent no inbound snoop", what));
    wait_until(t_sr + 250);
    t_low = cycle;
    refetch_rready_low(0, 1'b1);
    wait_until(t_sr + 300);
    t_release = cycle;
    refetch_release_write(0);
    for (int round = 0; round < 5; round++) begin
      wait_until(t_low + 300 * (round + 1));
      if (t_second < 0 && srs_of(x) - sr0 >= 2) t_second = u_fabric.snoop_times[x][snoops0 + 1];
      u_fabric.agent_op(1 + round, x, OP_STORE);
      u_fabric.agent_op(1 + round, x, OP_EVICT);
      refetch_invalidate(x, sent);
      if (sent) invalidates++;
      if (writes && round % 2 == 0) partial_write(1, round, x);
    end
    wait_until(t_low + 1600);
    if (t_second < 0 && srs_of(x) - sr0 >= 2) t_second = u_fabric.snoop_times[x][snoops0 + 1];
    t_high = cycle;
    refetch_rready_low(0, 1'b0);
    wait_quiet();
    refetch_expect_return(0, id, t0, 0, what, t_beat);
    if (t_second < 0) second = "not started while RREADY was low";
    else second = $sformatf("started at +%0d", t_second - t_sr);
    $display("%s: SR at %0d, marked at +200, RREADY low from +%0d to +%0d, older write sent at +%0d, second fetch %s, %0d inbound snoops of the line, %0d of them sent by the fabric alone, read returned at +%0d",
             what, t_sr, t_low - t_sr, t_high - t_sr, t_release - t_sr, second,
             answers_of(x) - answers0, invalidates, t_beat - t_sr);
    if (invalidates == 0) fail($sformatf("%s: no INVALIDATE reached the bridge during the hold", what));
    if (srs_of(x) - sr0 != 2)
      fail($sformatf("%s: %0d SRs for the read, expected 2", what, srs_of(x) - sr0));
    if (refetch_ars(x) - ars0 != 2)
      fail($sformatf("%s: %0d memory reads of the line, expected 2", what, refetch_ars(x) - ars0));
    if (t_beat < t_high)
      fail($sformatf("%s: the read returned at %0d while RREADY was low", what, t_beat));
    read_counter(COUNTER_REFETCH, refetch1);
    $display("%s: REFETCH counted %0d", what, refetch1 - refetch0);
    if (refetch1 - refetch0 > 1)
      fail($sformatf("%s: REFETCH counted %0d reads fetched again, expected at most one", what,
                     refetch1 - refetch0));
    u_fabric.agent_op(6, x, OP_LOAD);
  endtask

  task automatic t_refetch_once();
    refetch_watch = 1'b1;
    refetch_once_case(1'b0);
    refetch_once_case(1'b1);
    refetch_finish();
  endtask
