  // WRAP reads that revisit their start line, the held drained state, a one-cycle reset and write
  // lines that fail before their burst is validated

  localparam int CODE_CLEAN_INV = 6;
  localparam int COUNTER_RD_LINES_PORT1 = 4;

  typedef struct {
    longint     t;
    int         id;
    int         resp;
    bit [511:0] data;
  } wrap_beat_t;

  // R beats of port 1, the trackers of every SR by line, and AW and AR handshakes and B codes
  // seen at the ports
  wrap_beat_t wrap_beats[$];
  int         wrap_trackers[longint][$];
  longint     port_aw_handshakes[NPORT];
  longint     port_ar_handshakes[NPORT];
  longint     port_rlast[NPORT];
  longint     port_aw_last[NPORT];
  longint     port_ar_last[NPORT];
  int         port_last_bresp[NPORT];
  bit         accept_watch = 1'b0;
  int         accept_seen = 0;
  bit         first_edge_armed = 1'b0;
  logic [NPORT-1:0] first_edge_aw;
  logic [NPORT-1:0] first_edge_ar;

  // the WRAP and drained cases run on after a failed check, so that one run shows every case
  // that fails, and the test fails at its end
  int         case_faults = 0;
  string      case_first_fault;

  function automatic void note_fault(string why);
    $display("%0d CHECK FAILED: %s", cycle, why);
    if (case_faults == 0) case_first_fault = why;
    case_faults++;
  endfunction

  task automatic end_faults(int cases);
    if (case_faults > 0)
      fail($sformatf("%0d failed checks in %0d cases, the first: %s", case_faults, cases,
                     case_first_fault));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (first_edge_armed) begin
        first_edge_aw = s_awvalid;
        first_edge_ar = s_arvalid;
        first_edge_armed = 1'b0;
      end
      if (s_rvalid[1] && s_rready[1])
        wrap_beats.push_back('{cycle, int'(s_rid[1]), int'(s_rresp[1]), s_rdata[1]});
      for (int s = 0; s < NSLICE; s++)
        if (osnp_valid[s] && osnp_ready[s] && osnp_type[s] == 2'd0)
          wrap_trackers[longint'(osnp_addr[s])].push_back(int'(osnp_tag[s][7:0]));
      for (int p = 0; p < NPORT; p++) begin
        if (s_awvalid[p] && s_awready[p]) begin
          port_aw_handshakes[p]++;
          port_aw_last[p] = cycle;
        end
        if (s_arvalid[p] && s_arready[p]) begin
          port_ar_handshakes[p]++;
          port_ar_last[p] = cycle;
        end
        if (s_rvalid[p] && s_rready[p] && s_rlast[p]) port_rlast[p]++;
        if (s_bvalid[p] && s_bready[p]) port_last_bresp[p] = int'(s_bresp[p]);
      end
      if (accept_watch)
        accept_seen += $countones(s_awvalid & s_awready) + $countones(s_arvalid & s_arready);
    end
  end

  function automatic int tracker_count(longint line);
    int seen[int];
    if (!wrap_trackers.exists(line)) return 0;
    foreach (wrap_trackers[line][i]) seen[wrap_trackers[line][i]] = 1;
    return seen.num();
  endfunction

  function automatic int sr_count(longint line);
    return wrap_trackers.exists(line) ? wrap_trackers[line].size() : 0;
  endfunction

  // port 1 reads a WRAP container of lines at base that starts inside line split, and port 2
  // writes that whole line delay cycles after the AR. every line of the container is one line
  // transaction, so both groups of beats of the split line carry one value of it
  task automatic wrap_case(longint base, int size, int len, int offset, int split, int delay);
    int beats = len + 1;
    int lines = ((beats << size) + 63) / 64;
    longint start = base * 64 + offset;
    longint x = base + split;
    longint rd0, rd1, refetch0, refetch1;
    longint t_ar, t_aw;
    int first;
    int sr0[$];
    int trk0[$];
    int groups = 0;
    int old_bytes = 0;
    int new_bytes = 0;
    longint previous = -2;
    bit [511:0] new_data;
    string what = $sformatf("WRAP %0d x %0d bytes at %h, line %h written %0d cycles after the AR",
                            beats, 1 << size, start, x, delay);
    if (lines < 2 || start % (1 << size) != 0) fail($sformatf("%s: not a multi-line container", what));
    for (int i = 0; i < lines; i++) begin
      sr0.push_back(sr_count(base + i));
      trk0.push_back(tracker_count(base + i));
      if (sr0[i] != 0) fail($sformatf("%s: line %h was snooped before the case", what, base + i));
    end
    read_counter(COUNTER_RD_LINES_PORT1, rd0);
    read_counter(COUNTER_REFETCH, refetch0);
    first = wrap_beats.size();

    @(negedge clk);
    dev(1, mkreq(0, 1, start, len, size, 2));
    repeat (delay) @(negedge clk);
    dev(2, mkreq(1, 1, x * 64, 0, 6, 1));
    new_data = g_port[2].u_master.w_q[g_port[2].u_master.w_q.size() - 1].data;
    wait_quiet();
    t_ar = port_ar_last[1];
    t_aw = port_aw_last[2];

    // one line transaction per line of the container
    read_counter(COUNTER_RD_LINES_PORT1, rd1);
    read_counter(COUNTER_REFETCH, refetch1);
    if (rd1 - rd0 != lines)
      note_fault($sformatf("%s: P_RD_LINES(1) advanced by %0d, expected %0d", what, rd1 - rd0,
                           lines));
    for (int i = 0; i < lines; i++) begin
      automatic longint line = base + i;
      automatic int srs = sr_count(line) - sr0[i];
      automatic int trackers = tracker_count(line) - trk0[i];
      // the written line may be read with the write's hold and no SR, or fetched once more
      if (line == x ? srs > 1 + int'(refetch1 - refetch0) : srs != 1)
        note_fault($sformatf("%s: %0d SRs for line %h with %0d reads fetched again", what, srs,
                             line, refetch1 - refetch0));
      if (trackers > 1)
        note_fault($sformatf("%s: line %h was snooped by %0d trackers", what, line, trackers));
    end

    // every byte of the split line from one value; the written value differs in every byte
    if (wrap_beats.size() - first != beats)
      fail($sformatf("%s: %0d R beats, expected %0d", what, wrap_beats.size() - first, beats));
    for (int i = 0; i < beats; i++) begin
      automatic wrap_beat_t b = wrap_beats[first + i];
      automatic longint a = beat_address(start, size, len, 2, i);
      automatic bit [63:0] lanes = lanes_of(a, size);
      if (b.resp != 0) note_fault($sformatf("%s: beat %0d RRESP %0d", what, i, b.resp));
      if (a / 64 != x) continue;
      if (previous != i - 1) groups++;
      previous = i;
      for (int k = 0; k < 64; k++)
        if (lanes[k]) begin
          if (b.data[8*k+:8] == new_data[8*k+:8]) new_bytes++;
          else old_bytes++;
        end
    end
    if (groups != 2) fail($sformatf("%s: the split line has %0d groups of beats", what, groups));
    $display("%s: AR at %0d, AW at %0d, %0d line transactions, %0d SRs of the written line, bytes of it returned old %0d new %0d",
             what, t_ar, t_aw, rd1 - rd0, sr_count(x) - sr0[split], old_bytes, new_bytes);
    if (old_bytes != 0 && new_bytes != 0)
      note_fault($sformatf("%s: the line was returned torn, %0d bytes without and %0d with the write",
                           what, old_bytes, new_bytes));
    u_fabric.agent_op(delay % NAGENT, x, OP_LOAD);
  endtask

  task automatic t_wrap_read_one_line();
    // beat size, length, start offset in the container, index of the split line
    int shapes[5][4] = '{'{4, 7, 'h30, 0}, '{3, 15, 'h38, 0}, '{5, 3, 'h20, 0}, '{5, 7, 'ha0, 2},
                         '{4, 15, 'h50, 1}};
    int n = 0;
    for (int k = 0; k < 5; k++)
      for (int delay = 0; delay <= 6; delay++) begin
        wrap_case(coh_line(44000 + 8 * n), shapes[k][0], shapes[k][1], shapes[k][2], shapes[k][3],
                  delay);
        n++;
      end
    end_faults(n);
    pass();
  endtask

  // an inbound snoop while drained, with a window write delay cycles after its handshake
  task automatic drained_snoop_case(longint x, bit inv, int delay, int value);
    int s = m_slice_of(x);
    int status, readback;
    int resp;
    bit ok, err;
    int n0 = u_fabric.isnp_times.exists(x) ? u_fabric.isnp_times[x].size() : 0;
    string what = $sformatf("inbound %s to line %h, window write %0d cycles after it",
                            inv ? "INVALIDATE" : "READ", x, delay);
    if (m_isnp_probe(x) == 0) fail($sformatf("%s: the line has an inbound snoop open", what));
    fork
      u_fabric.inbound(x, inv, resp, ok);
      begin
        longint t0 = cycle;
        while (!u_fabric.isnp_times.exists(x) || u_fabric.isnp_times[x].size() == n0) begin
          @(posedge clk);
          if (cycle - t0 > 200) fail($sformatf("%s: the snoop was not taken", what));
        end
        repeat (delay) @(posedge clk);
        u_apb.write(m_reg("WIN_BASE_LO", 5), value, err);
        reg_read(m_reg("STATUS", 0), status);
        if (err) note_fault($sformatf("%s: PSLVERR on the window write while drained", what));
        if (!status[0])
          note_fault($sformatf("%s: STATUS %h, DRAINED cleared while DRAIN_REQ is set", what,
                               status));
        reg_read(m_reg("WIN_BASE_LO", 5), readback);
        if (readback != value)
          note_fault($sformatf("%s: WIN_BASE_LO(5) reads %h, written %h", what, readback, value));
      end
    join
    if (!ok) fail($sformatf("%s: the snoop was not answered", what));
    reg_read(m_reg("STATUS", 0), status);
    if (!status[0]) note_fault($sformatf("%s: STATUS %h after the answer", what, status));
    $display("%s: answered %s at cycle %0d, STATUS %h", what,
             resp ? "RELEASED" : "MISS", u_fabric.answer_times[x][u_fabric.answer_times[x].size() - 1],
             status);
  endtask

  // STATUS read back to back across an inbound snoop while drained
  task automatic drained_poll_case(longint x, bit inv);
    int status;
    int resp;
    int reads = 0;
    bit ok;
    bit done = 1'b0;
    string what = $sformatf("inbound %s to line %h", inv ? "INVALIDATE" : "READ", x);
    if (m_isnp_probe(x) == 0) fail($sformatf("%s: the line has an inbound snoop open", what));
    fork
      begin
        repeat (4) @(posedge clk);
        u_fabric.inbound(x, inv, resp, ok);
        repeat (30) @(posedge clk);
        done = 1'b1;
      end
      while (!done) begin
        reg_read(m_reg("STATUS", 0), status);
        reads++;
        if (!status[0])
          note_fault($sformatf("%s: STATUS %h at cycle %0d, DRAINED cleared while DRAIN_REQ is set",
                               what, status, cycle));
      end
    join
    $display("%s: DRAINED read 1 in %0d STATUS reads across the snoop", what, reads);
  endtask

  // traffic fed to every port until stopped: four-line writes and reads of lines of its own
  bit     feed_on = 1'b0;
  longint feed_count[NPORT];

  task automatic feed_ports();
    while (feed_on) begin
      for (int p = 0; p < NPORT; p++)
        if (queued(p) < 4) begin
          longint a = COH_BASE + 64'h0400_0000 + 64'h0040_0000 * p + feed_count[p] * 256;
          dev(p, mkreq(1, int'(feed_count[p] % 8), a, 3, 6, 1, user_of(p, 0, 0, 0, 0),
                       feed_count[p][0]));
          dev(p, mkreq(0, int'(feed_count[p] % 8), a + 64'h0020_0000, 3, 6, 1));
          feed_count[p]++;
        end
      @(posedge clk);
    end
  endtask

  // DRAIN_REQ written while every port presents AW and AR. once DRAINED reads 1 every burst that
  // was accepted has had its B or last R, and no port accepts another until DRAIN_REQ is cleared
  task automatic drained_traffic_case(int round);
    int status;
    longint t0, t_drained;
    longint aw0[NPORT], ar0[NPORT];
    string what = $sformatf("drain round %0d", round);
    repeat (30 + (round * 7) % 23) @(posedge clk);
    for (int p = 0; p < NPORT; p++) begin
      aw0[p] = port_aw_handshakes[p];
      ar0[p] = port_ar_handshakes[p];
    end
    reg_write(m_reg("CTRL", 0), ctrl_value | 4);
    t0 = cycle;
    do begin
      reg_read(m_reg("STATUS", 0), status);
      if (cycle - t0 > 20000) fail($sformatf("%s: DRAINED never set", what));
    end while (!status[0]);
    t_drained = cycle;
    @(negedge clk);
    for (int p = 0; p < NPORT; p++) begin
      automatic longint writes = refetch_aw_count(p) - b_done(p);
      automatic longint reads = port_ar_handshakes[p] - port_rlast[p];
      if (writes != 0 || reads != 0)
        note_fault($sformatf("%s: DRAINED read 1 at cycle %0d while port %0d had %0d write and %0d read bursts without their response",
                       what, t_drained, p, writes, reads));
    end
    if (m_outstanding() != 0)
      note_fault($sformatf("%s: DRAINED read 1 at cycle %0d with %0d bursts outstanding in the model",
                     what, t_drained, m_outstanding()));
    accept_seen = 0;
    accept_watch = 1'b1;
    repeat (40) @(posedge clk);
    reg_read(m_reg("STATUS", 0), status);
    if (!status[0]) note_fault($sformatf("%s: STATUS %h, DRAINED cleared while DRAIN_REQ is set", what, status));
    accept_watch = 1'b0;
    if (accept_seen != 0)
      note_fault($sformatf("%s: %0d AW or AR handshakes after DRAINED read 1", what, accept_seen));
    $display("%s: drained %0d cycles after DRAIN_REQ, %0d bursts accepted since the round began",
             what, t_drained - t0, port_aw_handshakes.sum() + port_ar_handshakes.sum() -
             aw0.sum() - ar0.sum());
    undrain();
  endtask

  task automatic t_drained_sticky();
    int status, value;
    bit err;
    int n = 0;
    longint t0 = cycle;
    reg_write(m_reg("CTRL", 0), ctrl_value | 4);
    do begin
      reg_read(m_reg("STATUS", 0), status);
      if (cycle - t0 > 20000) fail("STATUS.DRAINED never set after DRAIN_REQ");
    end while (!status[0]);
    for (int inv = 0; inv < 2; inv++) begin
      for (int delay = 0; delay <= 9; delay++) begin
        drained_snoop_case(slice_line(coh_line(45000 + 16 * n), n % NSLICE, 0), inv[0], delay,
                           32'h0005_1000 + n);
        n++;
      end
      drained_poll_case(slice_line(coh_line(45000 + 16 * n), n % NSLICE, 0), inv[0]);
      n++;
    end
    reg_write(m_reg("WIN_BASE_LO", 5), 0);
    undrain();
    reg_read(m_reg("STATUS", 0), status);
    if (status[0]) fail($sformatf("STATUS %h, DRAINED still set after DRAIN_REQ was cleared", status));
    u_apb.write(m_reg("WIN_BASE_LO", 5), 32'h0005_2000, err);
    reg_read(m_reg("WIN_BASE_LO", 5), value);
    if (!err || value != 0)
      fail($sformatf("window write after DRAIN_REQ was cleared: PSLVERR %0d, WIN_BASE_LO(5) reads %h",
                     err, value));

    // the drain under traffic presented on every port
    feed_on = 1'b1;
    fork
      feed_ports();
    join_none
    for (int round = 0; round < 16; round++) drained_traffic_case(round);
    feed_on = 1'b0;
    wait fork;
    wait_quiet();
    end_faults(n + 16);
    log_final();
    pass();
  endtask

  // a request on every port's AW and AR in the cycle after a reset of one rising edge. the
  // master models present a request only from the first edge after reset, so the outputs are set
  // here
  function automatic void present_now(int p, req_t w, req_t r);
    dev(p, w);
    dev(p, r);
    case (p)
      0: begin
        g_port[0].u_master.o_awvalid = 1'b1; g_port[0].u_master.o_awid = 8'(w.id);
        g_port[0].u_master.o_awaddr = 48'(w.addr); g_port[0].u_master.o_awlen = 8'(w.len);
        g_port[0].u_master.o_awsize = 3'(w.size); g_port[0].u_master.o_awburst = 2'(w.burst);
        g_port[0].u_master.o_awlock = w.lock; g_port[0].u_master.o_awuser = 20'(w.user);
        g_port[0].u_master.o_arvalid = 1'b1; g_port[0].u_master.o_arid = 8'(r.id);
        g_port[0].u_master.o_araddr = 48'(r.addr); g_port[0].u_master.o_arlen = 8'(r.len);
        g_port[0].u_master.o_arsize = 3'(r.size); g_port[0].u_master.o_arburst = 2'(r.burst);
        g_port[0].u_master.o_arlock = r.lock; g_port[0].u_master.o_aruser = 20'(r.user);
      end
      1: begin
        g_port[1].u_master.o_awvalid = 1'b1; g_port[1].u_master.o_awid = 8'(w.id);
        g_port[1].u_master.o_awaddr = 48'(w.addr); g_port[1].u_master.o_awlen = 8'(w.len);
        g_port[1].u_master.o_awsize = 3'(w.size); g_port[1].u_master.o_awburst = 2'(w.burst);
        g_port[1].u_master.o_awlock = w.lock; g_port[1].u_master.o_awuser = 20'(w.user);
        g_port[1].u_master.o_arvalid = 1'b1; g_port[1].u_master.o_arid = 8'(r.id);
        g_port[1].u_master.o_araddr = 48'(r.addr); g_port[1].u_master.o_arlen = 8'(r.len);
        g_port[1].u_master.o_arsize = 3'(r.size); g_port[1].u_master.o_arburst = 2'(r.burst);
        g_port[1].u_master.o_arlock = r.lock; g_port[1].u_master.o_aruser = 20'(r.user);
      end
      2: begin
        g_port[2].u_master.o_awvalid = 1'b1; g_port[2].u_master.o_awid = 8'(w.id);
        g_port[2].u_master.o_awaddr = 48'(w.addr); g_port[2].u_master.o_awlen = 8'(w.len);
        g_port[2].u_master.o_awsize = 3'(w.size); g_port[2].u_master.o_awburst = 2'(w.burst);
        g_port[2].u_master.o_awlock = w.lock; g_port[2].u_master.o_awuser = 20'(w.user);
        g_port[2].u_master.o_arvalid = 1'b1; g_port[2].u_master.o_arid = 8'(r.id);
        g_port[2].u_master.o_araddr = 48'(r.addr); g_port[2].u_master.o_arlen = 8'(r.len);
        g_port[2].u_master.o_arsize = 3'(r.size); g_port[2].u_master.o_arburst = 2'(r.burst);
        g_port[2].u_master.o_arlock = r.lock; g_port[2].u_master.o_aruser = 20'(r.user);
      end
      default: begin
        g_port[3].u_master.o_awvalid = 1'b1; g_port[3].u_master.o_awid = 8'(w.id);
        g_port[3].u_master.o_awaddr = 48'(w.addr); g_port[3].u_master.o_awlen = 8'(w.len);
        g_port[3].u_master.o_awsize = 3'(w.size); g_port[3].u_master.o_awburst = 2'(w.burst);
        g_port[3].u_master.o_awlock = w.lock; g_port[3].u_master.o_awuser = 20'(w.user);
        g_port[3].u_master.o_arvalid = 1'b1; g_port[3].u_master.o_arid = 8'(r.id);
        g_port[3].u_master.o_araddr = 48'(r.addr); g_port[3].u_master.o_arlen = 8'(r.len);
        g_port[3].u_master.o_arsize = 3'(r.size); g_port[3].u_master.o_arburst = 2'(r.burst);
        g_port[3].u_master.o_arlock = r.lock; g_port[3].u_master.o_aruser = 20'(r.user);
      end
    endcase
  endfunction

  // called at the negedge after the one edge in reset: requests on every port, reset released.
  // the window table is at its reset value, so each is answered DECERR
  task automatic first_cycle_requests(string what, int round);
    longint aw0 = port_aw_handshakes.sum();
    longint ar0 = port_ar_handshakes.sum();
    for (int i = 0; i < NUM_WINDOWS; i++) m_set_window(i, 0, 0, 0, 0, 0);
    for (int p = 0; p < NPORT; p++)
      present_now(p, mkreq(1, 1, COH_BASE + 64'h0010_0000 * round + p * 256, 3, 6, 1),
                  mkreq(0, 2, COH_BASE + 64'h0010_0000 * round + p * 256 + 4096, 1, 6, 1));
    first_edge_armed = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    if (first_edge_aw !== 4'hf || first_edge_ar !== 4'hf)
      fail($sformatf("%s: AWVALID %b and ARVALID %b at the first edge after reset", what,
                     first_edge_aw, first_edge_ar));
    $display("%s: %0d AW and %0d AR handshakes at the first edge after reset", what,
             port_aw_handshakes.sum() - aw0, port_ar_handshakes.sum() - ar0);
    wait_quiet();
  endtask

  // checked traffic on every port after a reset, with the records of the first-cycle requests
  task automatic reset_traffic_after(int round);
    bit found;
    setup();
    for (int n = 0; n < 20; n++)
      for (int p = 0; p < NPORT; p++)
        dev(p, mkreq(n % 2, n % 4, COH_BASE + 64'h0080_0000 + 64'h0010_0000 * round + 64'h0001_0000 * p +
                     (n / 2) * 256, n % 4, 6, 1, user_of(p, 0, 0, 0, 0), n % 3 == 0));
    wait_quiet();
    do log_pop(found); while (found);
    if (m_errors() > 0) fail("reference model mismatch after the one-cycle reset");
  endtask

  task automatic t_reset_one_cycle();
    int status;
    // from the power-up state, in reset for the first rising edge only
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    first_cycle_requests("power-up reset of one cycle", 0);
    reset_traffic_after(0);

    // the same from the drained state, so every register that feeds the ports was set before
    drain();
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    m_reset();
    @(negedge clk);
    first_cycle_requests("reset of one cycle while drained", 1);
    reg_read(m_reg("STATUS", 0), status);
    if (status[0]) fail($sformatf("STATUS %h after reset, DRAINED set", status));
    reset_traffic_after(1);
    log_final();
    pass();
  endtask

  // port 0 writes four lines and holds its last beat. line k's SRI or SI is answered CLEAN or not
  // at all, and the last beat goes once the line has failed
  task automatic fail_case(int kind, int k, bit full, int id);
    longint base = coh_line(46000 + 8 * id);
    longint x = base + k;
    int s = m_slice_of(x);
    int code = kind == F_CLEAN_INV ? CODE_CLEAN_INV : CODE_TIMEOUT;
    longint w0[4];
    longint b0 = b_done(0);
    longint n0 = snoops_of(x);
    longint t_snoop, t_last;
    bit [63:0] st[$];
    int info, lo, hi;
    string what = $sformatf("line %0d of the burst (%h) %s, %s", k, x,
                            kind == F_CLEAN_INV ? "answered CLEAN" : "not answered",
                            full ? "full line" : "partial line");
    for (int i = 0; i < 4; i++) begin
      automatic bit [63:0] m = {$urandom, $urandom};
      if (m == '1) m[0] = 1'b0;
      if (m == 0) m = 64'h00ff_f00f_0ff0_ff00;
      if (i == k && full) m = '1;
      st.push_back(m);
      w0[i] = m_line_writes(base + i);
    end
    w_stop(0, w_beats(0) + 3);
    u_fabric.inject(kind, x, 0, 6);
    dev_strobed(0, mkreq(1, id, base * 64, 3, 6, 1), st);
    wait_snoop(x, n0, "the line's snoop");
    t_snoop = last_snoop(x);
    wait_until(t_snoop + (kind == F_CLEAN_INV ? 60 : 360));
    if (b_done(0) != b0) fail($sformatf("%s: B before the last beat", what));
    t_last = cycle;
    w_stop(0, -1);
    wait_quiet();
    if (b_done(0) != b0 + 1) fail($sformatf("%s: no B for the burst", what));
    if (port_last_bresp[0] != 2)
      fail($sformatf("%s: BRESP %0d, expected SLVERR", what, port_last_bresp[0]));
    for (int i = 0; i < 4; i++) begin
      automatic longint writes = m_line_writes(base + i) - w0[i];
      if (i == k ? writes != 0 : writes != 1)
        fail($sformatf("%s: line %0d written %0d times", what, i, writes));
    end

    // one record, for the failed line
    repeat (50) @(posedge clk);
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
    reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
    if (!info[31] || info[3:0] != code || info[4] || !info[5] || info[7:6] != s || info[15:8] != 0 ||
        log_address(lo, hi) != x * 64)
      fail($sformatf("%s: record %h address %h, expected code %0d of slice %0d at %h", what, info,
                     log_address(lo, hi), code, s, x * 64));
    m_record(info, log_address(lo, hi));
    u_fabric.record_seen(info, log_address(lo, hi));
    reg_write(m_reg("ERR_LOG_POP", 0), 1);
    expect_no_log();
    $display("%s: snoop at %0d, last beat at %0d, B SLVERR, one record of code %0d, line not written",
             what, t_snoop, t_last, code);
    for (int i = 0; i < 4; i++) u_fabric.agent_op((id + i) % NAGENT, base + i, OP_LOAD);
  endtask

  task automatic t_fail_before_validation();
    int id = 0;
    set_timeout(64);
    for (int kind = 0; kind < 2; kind++)
      for (int k = 0; k < 3; k++)
        for (int full = 0; full < 2; full++) begin
          fail_case(kind == 0 ? F_CLEAN_INV : F_MISSING, k, full[0], id);
          id++;
        end
    fab_check();
    log_final();
    pass();
  endtask
