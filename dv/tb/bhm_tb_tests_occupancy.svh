  // tracker occupancy of slice 0, seen at its memory master and its outbound snoop channel

  localparam int OCC_RD_CAP = 64;
  localparam int OCC_RD_RESERVE = 4;
  localparam int OCC_WR_CAP = 24;
  localparam int OCC_WR_RESERVE = 1;

  // port of every line the fill phases send to slice 0
  int     occ_port[longint];
  longint occ_found[$];
  bit     occ_on = 1'b0;
  longint occ_last_change;

  // memory reads outstanding, by port
  int     occ_rd[NPORT];
  int     occ_rd_total;
  int     occ_rd_max[NPORT];
  int     occ_rd_total_max;

  // write snoops outstanding, by tracker index and by port
  longint occ_wr_trk[int];
  int     occ_wr[NPORT];
  int     occ_wr_total;
  int     occ_wr_max[NPORT];
  int     occ_wr_total_max;

  task automatic occ_start();
    occ_wr_trk.delete();
    for (int p = 0; p < NPORT; p++) begin
      occ_rd[p] = 0;
      occ_rd_max[p] = 0;
      occ_wr[p] = 0;
      occ_wr_max[p] = 0;
    end
    occ_rd_total = 0;
    occ_rd_total_max = 0;
    occ_wr_total = 0;
    occ_wr_total_max = 0;
    occ_last_change = cycle;
    occ_on = 1'b1;
  endtask

  // write snoop handshakes and their answers
  always @(posedge clk) begin
    if (occ_on && rst_n) begin
      if (cresp_valid[0]) occ_wr_trk.delete(int'(cresp_tag[0][7:0]));
      if (osnp_valid[0] && osnp_ready[0] && osnp_type[0] != 2'd0) begin
        automatic int trk = int'(osnp_tag[0][7:0]);
        if (occ_wr_trk.exists(trk))
          fail($sformatf("slice 0 tracker %0d issued a write snoop for line %h while its snoop for line %h is outstanding",
                         trk, osnp_addr[0], occ_wr_trk[trk]));
        occ_wr_trk[trk] = longint'(osnp_addr[0]);
      end
    end
  end

  always @(negedge clk) begin
    if (occ_on && rst_n) occ_sample();
  end

  task automatic occ_sample();
    int rd[NPORT];
    int wr[NPORT];
    int rd_total = g_slice[0].u_mem.r_q.size();
    int wr_total = occ_wr_trk.num();
    bit changed = rd_total != occ_rd_total || wr_total != occ_wr_total;
    for (int p = 0; p < NPORT; p++) begin
      rd[p] = 0;
      wr[p] = 0;
    end
    for (int i = 0; i < rd_total; i++) begin
      automatic longint line = g_slice[0].u_mem.r_q[i].line;
      if (occ_port.exists(line)) rd[occ_port[line]]++;
    end
    foreach (occ_wr_trk[t]) if (occ_port.exists(occ_wr_trk[t])) wr[occ_port[occ_wr_trk[t]]]++;

    if (rd_total > RD_TRK)
      fail($sformatf("slice 0 has %0d memory reads outstanding, more than its %0d read trackers",
                     rd_total, RD_TRK));
    if (wr_total > WR_TRK)
      fail($sformatf("slice 0 has %0d write snoops outstanding, more than its %0d write trackers",
                     wr_total, WR_TRK));
    for (int p = 0; p < NPORT; p++) begin
      if (rd[p] > OCC_RD_CAP)
        fail($sformatf("port %0d has %0d memory reads outstanding in slice 0, above its cap of %0d",
                       p, rd[p], OCC_RD_CAP));
      if (wr[p] > OCC_WR_CAP)
        fail($sformatf("port %0d has %0d write snoops outstanding in slice 0, above its cap of %0d",
                       p, wr[p], OCC_WR_CAP));
      if (rd[p] != occ_rd[p] || wr[p] != occ_wr[p]) changed = 1'b1;
      occ_rd[p] = rd[p];
      occ_wr[p] = wr[p];
      if (rd[p] > occ_rd_max[p]) occ_rd_max[p] = rd[p];
      if (wr[p] > occ_wr_max[p]) occ_wr_max[p] = wr[p];
    end
    occ_rd_total = rd_total;
    occ_wr_total = wr_total;
    if (rd_total > occ_rd_total_max) occ_rd_total_max = rd_total;
    if (wr_total > occ_wr_total_max) occ_wr_total_max = wr_total;
    if (changed) occ_last_change = cycle;
  endtask

  function automatic string occ_counts(bit write);
    string s = "";
    for (int p = 0; p < NPORT; p++)
      s = {s, $sformatf(" port %0d %0d", p, write ? occ_wr[p] : occ_rd[p])};
    return $sformatf("%0d in all,%s", write ? occ_wr_total : occ_rd_total, s);
  endfunction

  // the share of each port when the ports arrive in the given order, each with more requests than
  // its cap: a port takes the free trackers up to its cap, less the reserves of the ports that
  // hold fewer than their reserve
  function automatic void occ_expected(int trackers, int cap, int reserve, int order[NPORT],
                                       int arrived, output int held[NPORT]);
    for (int p = 0; p < NPORT; p++) held[p] = 0;
    for (int k = 0; k < arrived; k++) begin
      automatic int p = order[k];
      automatic int free = trackers;
      for (int q = 0; q < NPORT; q++) begin
        free -= held[q];
        if (q != p && held[q] < reserve) free -= reserve - held[q];
      end
      held[p] = free < cap ? free : cap;
    end
  endfunction

  // until port p holds want, or nothing has changed for quiet cycles
  task automatic occ_wait(bit write, int p, int want, int quiet);
    do @(posedge clk);
    while ((p < 0 ? (write ? occ_wr_total : occ_rd_total)
                  : (write ? occ_wr[p] : occ_rd[p])) != want && cycle - occ_last_change < quiet);
    repeat (2) @(posedge clk);
  endtask

  // k lines of slice 0 from base_line, as pairs of neighbours in one 4 KB page when pairs is set
  function automatic void occ_lines(longint base_line, int k, bit pairs);
    longint line = base_line;
    occ_found.delete();
    while (occ_found.size() < k) begin
      if (m_slice_of(line) == 0 &&
          (!pairs || (m_slice_of(line + 1) == 0 && (line + 1) % 64 != 0))) begin
        occ_found.push_back(line);
        line += pairs ? 2 : 1;
      end else begin
        line++;
      end
    end
  endfunction

  function automatic void occ_mem_hold(bit reads, bit hold);
    if (reads) g_slice[0].u_mem.hold_r = hold;
    else g_slice[0].u_mem.hold_b = hold;
  endfunction

  function automatic int occ_arids();
    bit seen[256];
    int distinct = 0;
    for (int i = 0; i < g_slice[0].u_mem.r_q.size(); i++) begin
      automatic int id = g_slice[0].u_mem.r_q[i].id;
      if (id > 255 || id < 0) return -1;
      if (!seen[id]) distinct++;
      seen[id] = 1'b1;
    end
    return distinct;
  endfunction

  function automatic string occ_mem_writes();
    int by_port[NPORT];
    string s = "";
    for (int p = 0; p < NPORT; p++) by_port[p] = 0;
    for (int i = 0; i < g_slice[0].u_mem.b_q.size(); i++) begin
      automatic longint line = g_slice[0].u_mem.b_q[i].line;
      if (occ_port.exists(line)) by_port[occ_port[line]]++;
    end
    for (int p = 0; p < NPORT; p++) s = {s, $sformatf(" port %0d %0d", p, by_port[p])};
    return $sformatf("%0d in all,%s", g_slice[0].u_mem.b_q.size(), s);
  endfunction

  // reads of slice 0 against held memory answers, one port after the other
  task automatic t_occ_reads();
    int order[NPORT] = '{0, 1, 2, 3};
    int held[NPORT];
    int per_port = 48;
    longint lines[$];
    $display("memory R held on slice 0, %0d two-line coherent read bursts per port, ports in turn",
             per_port);
    occ_start();
    occ_mem_hold(1'b1, 1'b1);
    for (int k = 0; k < NPORT; k++) begin
      automatic int p = order[k];
      occ_lines((COH_BASE + 64'h0400_0000 + 64'h0040_0000 * p) >> 6, per_port, 1'b1);
      lines = occ_found;
      foreach (lines[i]) begin
        occ_port[lines[i]] = p;
        occ_port[lines[i] + 1] = p;
      end
      foreach (lines[i]) dev(p, mkreq(0, i % 16, lines[i] * 64, 1, 6, 1));
      occ_expected(RD_TRK, OCC_RD_CAP, OCC_RD_RESERVE, order, k + 1, held);
      occ_wait(1'b0, p, held[p], 150);
      $display("cycle %0d after port %0d: %s", cycle, p, occ_counts(1'b0));
      for (int q = 0; q < NPORT; q++)
        if (occ_rd[q] != held[q])
          fail($sformatf("after port %0d: port %0d has %0d memory reads outstanding in slice 0, expected %0d (%s)",
                         p, q, occ_rd[q], held[q], occ_counts(1'b0)));
    end
    if (occ_rd_total != RD_TRK)
      fail($sformatf("slice 0 holds %0d memory reads, expected all %0d read trackers", occ_rd_total,
                     RD_TRK));
    if (occ_arids() != RD_TRK)
      fail($sformatf("%0d distinct ARIDs among %0d outstanding reads", occ_arids(), occ_rd_total));
    for (int p = 0; p < NPORT; p++)
      if (occ_rd_max[p] < OCC_RD_RESERVE)
        fail($sformatf("port %0d never reached its reserve of %0d read trackers", p,
                       OCC_RD_RESERVE));

    occ_mem_hold(1'b1, 1'b0);
    wait_quiet();
    occ_on = 1'b0;
    $display("largest counts: %0d in all, ports %0d %0d %0d %0d", occ_rd_total_max, occ_rd_max[0],
             occ_rd_max[1], occ_rd_max[2], occ_rd_max[3]);
    pass();
  endtask

  // writes of slice 0 with their snoop answers delayed and memory B held, one port after the other
  task automatic t_occ_writes();
    int order[NPORT] = '{0, 1, 2, 3};
    int held[NPORT];
    int per_port = 40;
    longint lines[NPORT][$];
    bit [63:0] st[$];
    st.push_back(64'h00ff_0000_ff00_0f0f);
    // the answers stay inside the reset snoop timeout of 512 cycles
    u_fabric.snp_latency = 440;
    $display("memory B held and snoops answered after %0d cycles on slice 0, %0d writes per port, ports in turn",
             u_fabric.snp_latency, per_port);
    occ_start();
    occ_mem_hold(1'b0, 1'b1);
    for (int k = 0; k < NPORT; k++) begin
      automatic int p = order[k];
      occ_lines((COH_BASE + 64'h0500_0000 + 64'h0040_0000 * p) >> 6, per_port, 1'b0);
      lines[p] = occ_found;
      foreach (lines[p][i]) occ_port[lines[p][i]] = p;
      foreach (lines[p][i])
        if (i % 4 == 3) dev_strobed(p, mkreq(1, i % 8, lines[p][i] * 64, 0, 6, 1), st);
        else dev(p, mkreq(1, i % 8, lines[p][i] * 64, 0, 6, 1));
      occ_expected(WR_TRK, OCC_WR_CAP, OCC_WR_RESERVE, order, k + 1, held);
      occ_wait(1'b1, p, held[p], 40);
      $display("cycle %0d after port %0d: %s", cycle, p, occ_counts(1'b1));
      for (int q = 0; q < NPORT; q++)
        if (occ_wr[q] != held[q])
          fail($sformatf("after port %0d: port %0d has %0d write snoops outstanding in slice 0, expected %0d (%s)",
                         p, q, occ_wr[q], held[q], occ_counts(1'b1)));
    end
    if (occ_wr_total != WR_TRK)
      fail($sformatf("slice 0 has %0d write snoops outstanding, expected all %0d write trackers",
                     occ_wr_total, WR_TRK));
    for (int p = 0; p < NPORT; p++)
      if (occ_wr_max[p] < OCC_WR_RESERVE)
        fail($sformatf("port %0d never reached its reserve of %0d write tracker", p,
                       OCC_WR_RESERVE));

    u_fabric.snp_latency = 40;
    repeat (300) @(posedge clk);
    $display("cycle %0d memory writes awaiting B: %s", cycle, occ_mem_writes());
    occ_mem_hold(1'b0, 1'b0);
    wait_quiet();
    occ_on = 1'b0;
    for (int p = 0; p < NPORT; p++)
      foreach (lines[p][i])
        if (m_line_writes(lines[p][i]) != 1)
          fail($sformatf("line %h of port %0d written %0d times, expected once", lines[p][i], p,
                         m_line_writes(lines[p][i])));
    $display("largest counts: %0d in all, ports %0d %0d %0d %0d", occ_wr_total_max, occ_wr_max[0],
             occ_wr_max[1], occ_wr_max[2], occ_wr_max[3]);
    pass();
  endtask

  // random traffic with fabric faults and memory errors, then every tracker of slice 0 filled. the
  // traffic and backpressure are those of use case 4, which meet the completion bound, so that the
  // fill is reached
  task automatic t_occ_no_leak();
    int per_port = 150;
    int pool_lines = 1024;
    int fill_reads = 48;
    int fill_writes = 40;
    longint lines[NPORT][$];
    void'($value$plusargs("requests=%d", per_port));
    set_modes(1, 1, 0, 2);
    $display("random phase: %0d requests per port over %0d lines with fabric faults and memory errors",
             per_port, pool_lines);

    // random phase
    port_pressure(20, 15, 20, 0, 0);
    mem_pressure(10, 10, 10, 0);
    u_fabric.snp_jitter = 20;
    u_fabric.sdata_delay_max = 3;
    u_fabric.osnp_stall = 10;
    u_fabric.agent_think = 40;
    g_slice[0].u_mem.rd_err_every = 53;
    g_slice[0].u_mem.wr_err_every = 59;
    g_slice[0].u_mem.refresh_err_every = 7;
    g_slice[1].u_mem.rd_err_every = 61;
    g_slice[1].u_mem.wr_err_every = 47;
    g_slice[1].u_mem.err_code = 3;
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
    for (int k = 1; k < F_KINDS + 1; k++)
      if (u_fabric.kind_enabled(k) && u_fabric.fault_count[k] == 0)
        fail($sformatf("no fabric fault of kind %0d was applied", k));
    $display("random phase drained at cycle %0d", cycle);

    // quiet environment for the fill
    port_pressure(0, 0, 0, 0, 0);
    mem_pressure(0, 0, 0, 0);
    u_fabric.snp_jitter = 0;
    u_fabric.sdata_delay_max = 0;
    u_fabric.osnp_stall = 0;
    for (int s = 0; s < NSLICE; s++)
      for (int k = 0; k < F_KINDS + 1; k++) u_fabric.fault_rate[s][k] = 0;
    g_slice[0].u_mem.rd_err_every = 0;
    g_slice[0].u_mem.wr_err_every = 0;
    g_slice[0].u_mem.refresh_err_every = 0;
    g_slice[1].u_mem.rd_err_every = 0;
    g_slice[1].u_mem.wr_err_every = 0;
    // a quarantine keeps its tracker after the failed request has been answered, for at least the
    // response bound of fabric rule 5 from its snoop, so the fill starts well after that
    repeat (2000) @(posedge clk);

    // non-snooped reads from every port at once
    occ_start();
    occ_mem_hold(1'b1, 1'b1);
    for (int p = 0; p < NPORT; p++) begin
      occ_lines((NS_BASE + 64'h0040_0000 * p) >> 6, fill_reads, 1'b0);
      lines[p] = occ_found;
      foreach (lines[p][i]) occ_port[lines[p][i]] = p;
    end
    for (int i = 0; i < fill_reads; i++)
      for (int p = 0; p < NPORT; p++) dev(p, mkreq(0, i % 16, lines[p][i] * 64, 0, 6, 1));
    occ_wait(1'b0, -1, RD_TRK, 150);
    $display("cycle %0d read fill: %s, %0d distinct ARIDs", cycle, occ_counts(1'b0), occ_arids());
    if (occ_rd_total != RD_TRK)
      fail($sformatf("slice 0 reached %0d outstanding memory reads after the random phase, expected %0d (%s)",
                     occ_rd_total, RD_TRK, occ_counts(1'b0)));
    if (occ_arids() != RD_TRK)
      fail($sformatf("%0d distinct ARIDs among %0d outstanding reads", occ_arids(), occ_rd_total));
    for (int p = 0; p < NPORT; p++)
      if (occ_rd[p] < OCC_RD_RESERVE)
        fail($sformatf("port %0d holds %0d read trackers of slice 0, below its reserve of %0d", p,
                       occ_rd[p], OCC_RD_RESERVE));
    occ_mem_hold(1'b1, 1'b0);
    wait_quiet();
    occ_on = 1'b0;

    // coherent writes from every port at once, snoop answers delayed and memory B held
    u_fabric.snp_latency = 440;
    occ_start();
    occ_mem_hold(1'b0, 1'b1);
    for (int p = 0; p < NPORT; p++) begin
      occ_lines((COH_BASE + 64'h0600_0000 + 64'h0040_0000 * p) >> 6, fill_writes, 1'b0);
      lines[p] = occ_found;
      foreach (lines[p][i]) occ_port[lines[p][i]] = p;
    end
    for (int i = 0; i < fill_writes; i++)
      for (int p = 0; p < NPORT; p++) dev(p, mkreq(1, i % 8, lines[p][i] * 64, 0, 6, 1));
    occ_wait(1'b1, -1, WR_TRK, 60);
    $display("cycle %0d write fill: %s", cycle, occ_counts(1'b1));
    if (occ_wr_total != WR_TRK)
      fail($sformatf("slice 0 reached %0d outstanding write snoops after the random phase, expected %0d (%s)",
                     occ_wr_total, WR_TRK, occ_counts(1'b1)));
    for (int p = 0; p < NPORT; p++)
      if (occ_wr[p] < OCC_WR_RESERVE)
        fail($sformatf("port %0d holds %0d write trackers of slice 0, below its reserve of %0d", p,
                       occ_wr[p], OCC_WR_RESERVE));
    u_fabric.snp_latency = 40;
    repeat (300) @(posedge clk);
    $display("cycle %0d memory writes awaiting B: %s", cycle, occ_mem_writes());
    occ_mem_hold(1'b0, 1'b0);
    wait_quiet();
    occ_on = 1'b0;
    pass();
  endtask
