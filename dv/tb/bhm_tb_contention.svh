  // every request as the root ports show it, for the contention bound

  typedef struct {
    int     port;
    bit     write;
    int     id;
    longint addr;
    int     len;
    int     size;
    int     burst;
    int     user;
    bit     snooped;
    bit     checked;
    int     timeout;
    longint t_accept;
    longint t_start;
    longint t_done;
    int     beats;
    int     mode;
    int     prev;
    int     n_order;
    int     common;
    int     common_dyn;
    int     seen_by;
  } cb_req_t;

  // terms of the contention bound that the interface specification fixes
  localparam int CB_F = 1040;
  localparam int CB_INBOUND = 16;
  localparam int CB_WR_CAP = 24;
  localparam int CB_RD_CAP = 64;
  localparam int CB_YIELD_LIMIT = 256;

  // +contention checks every request against its own bound, in place of the request watchdog
  bit      cb_on = $test$plusargs("contention");
  cb_req_t cb_req[$];
  longint  cb_lines[int][$];
  int      cb_open[int];
  int      cb_wid[NPORT][256][$];
  int      cb_rid[NPORT][256][$];
  int      cb_wdata[NPORT][$];
  longint  cb_wearly[NPORT][$];
  int      cb_on_line[longint][$];
  // lines of the writes that the request waits for, and per own line the requests counted
  longint  cb_order_lines[int][$];
  int      cb_own[int][$];
  int      cb_blockers[int][$];
  int      cb_watch[longint][$];
  int      cb_out[NPORT][2][NSLICE];
  int      tb_mode[NPORT];
  int      cb_over;
  int      cb_over_uc4;
  int      cb_longest = -1;
  int      cb_tightest = -1;
  longint  cb_tightest_limit;

  function automatic int cb_class(int user);
    bit [15:0] r = 16'(user);
    bit [2:0] c;
    c[0] = r[0] ^ r[3] ^ r[6] ^ r[9] ^ r[12] ^ r[15];
    c[1] = r[1] ^ r[4] ^ r[7] ^ r[10] ^ r[13];
    c[2] = r[2] ^ r[5] ^ r[8] ^ r[11] ^ r[14];
    return int'(c);
  endfunction

  function automatic longint cb_elapsed(int r, longint now);
    return (cb_req[r].t_done >= 0 ? cb_req[r].t_done : now) - cb_req[r].t_start;
  endfunction

  // window kind at a byte address as the tests program the windows
  function automatic bit cb_coherent(longint a, int user);
    if (a >= COH_BASE && a <= COH_BASE + 64'h0fff_ffff) return 1'b1;
    if (a >= NSH_BASE && a <= NSH_BASE + 64'h00ff_ffff) return !user[18];
    return 1'b0;
  endfunction

  // the lines a burst touches, as the root port splits it
  function automatic void cb_split(int r);
    cb_req_t q = cb_req[r];
    longint first = q.addr >> 6;
    longint last;
    longint bytes = longint'(1) << q.size;
    if (q.burst == 1) begin
      last = ((q.addr & ~(bytes - 1)) + bytes * (q.len + 1) - 1) >> 6;
    end else if (q.burst == 2) begin
      longint total = bytes * (q.len + 1);
      first = (q.addr & ~(total - 1)) >> 6;
      last = ((q.addr & ~(total - 1)) + total - 1) >> 6;
    end else begin
      last = first;
    end
    for (longint x = first; x <= last; x++) cb_lines[r].push_back(x);
  endfunction

  function automatic int cb_accept(int p, bit write, int id, longint addr, int len, int size,
                                   int burst, bit lock, int user);
    cb_req_t q;
    int r = cb_req.size();
    longint total = (longint'(1) << size) * (len + 1);
    bit legal = burst != 3 && size <= 6 &&
                !(burst == 2 && ((len != 1 && len != 3 && len != 7 && len != 15) ||
                                 (addr & ((longint'(1) << size) - 1)) != 0)) &&
                !(burst == 0 && len > 15);
    q.port = p;
    q.write = write;
    q.id = id;
    q.addr = addr;
    q.len = len;
    q.size = size;
    q.burst = burst;
    q.user = user;
    q.t_accept = cycle;
    q.t_start = cycle;
    q.t_done = -1;
    q.beats = len + 1;
    q.mode = tb_mode[p];
    q.prev = -1;
    q.n_order = 0;
    q.common = 0;
    q.common_dyn = 0;
    q.seen_by = -1;
    q.timeout = u_fabric.timeout_cycles;
    q.checked = legal &&
                !(burst == 1 && (addr >> 12) != (((addr & ~((longint'(1) << size) - 1)) + total - 1) >> 12)) &&
                ((addr >= COH_BASE && addr <= COH_BASE + 64'h0fff_ffff) ||
                 (addr >= NS_BASE && addr <= NS_BASE + 64'h00ff_ffff) ||
                 (addr >= NSH_BASE && addr <= NSH_BASE + 64'h00ff_ffff)) &&
                !((addr >= COH_BASE && addr <= COH_BASE + 64'h0fff_ffff ||
                   addr >= NSH_BASE && addr <= NSH_BASE + 64'h00ff_ffff) && (burst == 0 || lock));
    if (write && user[19] && ctrl_value[1]) q.checked = 1'b0;
    q.snooped = q.checked && cb_coherent(addr, user);
    cb_req.push_back(q);
    if (q.checked) begin
      cb_split(r);
      foreach (cb_lines[r][i]) begin
        automatic int s = m_slice_of(cb_lines[r][i]);
        cb_out[p][write][s] = cb_out[p][write][s] + 1;
      end
    end
    return r;
  endfunction

  // a write starts at the later of its AW handshake and its last W handshake
  function automatic void cb_w_beats(int p);
    while (cb_wdata[p].size() > 0 && cb_wearly[p].size() >= cb_req[cb_wdata[p][0]].beats) begin
      automatic int r = cb_wdata[p].pop_front();
      automatic longint t_last = 0;
      for (int i = 0; i < cb_req[r].beats; i++) t_last = cb_wearly[p].pop_front();
      if (t_last > cb_req[r].t_start) cb_req[r].t_start = t_last;
      cb_req[r].beats = 0;
    end
  endfunction

  function automatic void cb_finish(int r);
    longint took;
    longint limit;
    cb_req[r].t_done = cycle;
    cb_open.delete(r);
    if (cb_req[r].checked)
      foreach (cb_lines[r][i]) begin
        automatic int s = m_slice_of(cb_lines[r][i]);
        automatic int p = cb_req[r].port;
        automatic int w = cb_req[r].write;
        cb_out[p][w][s] = cb_out[p][w][s] - 1;
      end
    took = cb_elapsed(r, cycle);
    if (cb_longest < 0 || took > cb_elapsed(cb_longest, cycle)) cb_longest = r;
    if (took > cb_req[r].timeout + 2000) cb_over_uc4++;
    // the bound is never below the timeout plus 2,000, so only longer requests are measured
    if (!cb_on || took <= cb_req[r].timeout + 2000) return;
    limit = cb_limit(r);
    // a limit of -1 means the trackers it waited for are still held, so it was placed early
    if (limit < 0) return;
    if (cb_tightest < 0 || took * cb_tightest_limit > cb_elapsed(cb_tightest, cycle) * limit) begin
      cb_tightest = r;
      cb_tightest_limit = limit;
    end
    if (took > limit) begin
      if (cb_over < 4) begin
        $display("contention bound: request %0d completed after %0d cycles, bound %0d", r, took,
                 cb_limit(r));
        cb_trace(r, cycle);
      end
      cb_over++;
    end
  endfunction

  for (genvar p = 0; p < NPORT; p++) begin : g_cb_port
    always @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < 256; i++) begin
          cb_wid[p][i].delete();
          cb_rid[p][i].delete();
        end
        cb_wdata[p].delete();
        cb_wearly[p].delete();
      end else begin
        if (s_awvalid[p] && s_awready[p]) begin
          automatic int r = cb_accept(p, 1'b1, int'(s_awid[p]), longint'(s_awaddr[p]),
                                      int'(s_awlen[p]), int'(s_awsize[p]), int'(s_awburst[p]),
                                      s_awlock[p], int'(s_awuser[p]));
          cb_wid[p][s_awid[p]].push_back(r);
          cb_wdata[p].push_back(r);
          cb_open[r] = 1;
          if (cb_on) begin
            cb_start(r);
            cb_arrival(r);
          end
        end
        if (s_arvalid[p] && s_arready[p]) begin
          automatic int r = cb_accept(p, 1'b0, int'(s_arid[p]), longint'(s_araddr[p]),
                                      int'(s_arlen[p]), int'(s_arsize[p]), int'(s_arburst[p]),
                                      s_arlock[p], int'(s_aruser[p]));
          cb_rid[p][s_arid[p]].push_back(r);
          cb_open[r] = 1;
          if (cb_on) begin
            cb_start(r);
            cb_arrival(r);
          end
        end
        if (s_wvalid[p] && s_wready[p]) cb_wearly[p].push_back(cycle);
        cb_w_beats(p);
        if (s_bvalid[p] && cb_wid[p][s_bid[p]].size() > 0) begin
          automatic int r = cb_wid[p][s_bid[p]][0];
          if (cb_req[r].t_done < 0) cb_finish(r);
          if (s_bready[p]) void'(cb_wid[p][s_bid[p]].pop_front());
        end
        if (s_rvalid[p] && s_rlast[p] && cb_rid[p][s_rid[p]].size() > 0) begin
          automatic int r = cb_rid[p][s_rid[p]][0];
          if (cb_req[r].t_done < 0) cb_finish(r);
          if (s_rready[p]) void'(cb_rid[p][s_rid[p]].pop_front());
        end
      end
    end
  end

  // requests of a line for the counts, reads twice
  function automatic int cb_weight(int q);
    return cb_req[q].write ? 1 : 2;
  endfunction

  function automatic bit cb_line_in(longint x, longint lines[$]);
    foreach (lines[i]) if (lines[i] == x) return 1'b1;
    return 1'b0;
  endfunction

  // the older writes that a request of this port, mode and attributes waits for directly: 2 all,
  // 1 those of its class, 0 none
  function automatic int cb_waits(bit write, int mode, int user);
    bit ro = user[16];
    bit ido = user[17];
    if (mode == 0) return 2;
    if (write && ro) return 0;
    if (mode == 2 && ido) return 1;
    return 2;
  endfunction

  // counts of the contention bound at acceptance
  function automatic void cb_start(int r);
    int p = cb_req[r].port;
    int older[$];
    bit any_all = 1'b0;
    bit [7:0] classes = '0;
    int direct = cb_waits(cb_req[r].write, cb_req[r].mode, cb_req[r].user);
    int counted[int];
    bit [NSLICE-1:0] full = '0;
    int ids[$];

    // the previous burst of its AXI ID still outstanding
    if (cb_req[r].write) ids = cb_wid[p][cb_req[r].id];
    else ids = cb_rid[p][cb_req[r].id];
    if (ids.size() > 1 && cb_req[ids[ids.size() - 2]].t_done < 0) cb_req[r].prev = ids[ids.size() - 2];
    if (!cb_req[r].checked) return;

    // n_order: older writes of the port without their B, directly or through one another
    foreach (cb_open[q])
      if (q != r && cb_req[q].port == p && cb_req[q].write && cb_req[q].checked) older.push_back(q);
    for (int i = older.size() - 1; i >= 0; i--) begin
      automatic int w = older[i];
      automatic int wc = cb_class(cb_req[w].user);
      automatic int ww;
      if (!(direct == 2 || direct == 1 && wc == cb_class(cb_req[r].user) || any_all || classes[wc]))
        continue;
      counted[w] = 1;
      cb_req[r].n_order += cb_lines[w].size();
      foreach (cb_lines[w][k])
        if (!cb_line_in(cb_lines[w][k], cb_order_lines[r])) cb_order_lines[r].push_back(cb_lines[w][k]);
      ww = cb_waits(1'b1, cb_req[w].mode, cb_req[w].user);
      if (ww == 2) any_all = 1'b1;
      if (ww == 1) classes[wc] = 1'b1;
    end

    // n_line on the lines of those writes, one holder per write line
    cb_req[r].common = cb_req[r].n_order;
    foreach (cb_order_lines[r][k]) begin
      automatic longint x = cb_order_lines[r][k];
      if (cb_on_line.exists(x))
        foreach (cb_on_line[x][i]) begin
          automatic int q = cb_on_line[x][i];
          if (q == r || counted.exists(q) || cb_req[q].t_done >= 0) continue;
          counted[q] = 1;
          cb_req[r].common += cb_weight(q);
        end
      cb_watch[x].push_back(r);
    end

    // n_line on its own lines, one holder per line
    foreach (cb_lines[r][j]) begin
      automatic longint x = cb_lines[r][j];
      automatic int n = 1;
      if (cb_on_line.exists(x))
        foreach (cb_on_line[x][i]) begin
          automatic int q = cb_on_line[x][i];
          if (q == r || counted.exists(q) || cb_req[q].t_done >= 0) continue;
          n += cb_weight(q);
        end
      cb_own[r].push_back(n);
      if (!cb_line_in(x, cb_order_lines[r])) cb_watch[x].push_back(r);
    end

    // a port at its tracker cap in a slice, or a slice whose free trackers are kept for the other
    // ports, may not place the request at once
    foreach (cb_lines[r][j]) begin
      automatic int s = m_slice_of(cb_lines[r][j]);
      automatic int w = cb_req[r].write;
      automatic int total = 0;
      for (int k = 0; k < NPORT; k++) total += cb_out[k][w][s];
      if (cb_out[p][w][s] - 1 >= (w ? CB_WR_CAP : CB_RD_CAP) ||
          total - 1 >= (w ? WR_TRK - (NPORT - 1) : RD_TRK - 4 * (NPORT - 1)))
        full[s] = 1'b1;
    end
    if (full != 0)
      foreach (cb_open[q])
        if (q != r && cb_req[q].port == p && cb_req[q].write == cb_req[r].write && cb_req[q].checked)
          foreach (cb_lines[q][k])
            if (full[m_slice_of(cb_lines[q][k])]) begin
              cb_blockers[r].push_back(q);
              break;
            end

    // the request's own lines, for the requests that other ports send to them later
    foreach (cb_lines[r][j]) cb_on_line[cb_lines[r][j]].push_back(r);
  endfunction

  // a request of another port accepted on a line that an open request counts
  function automatic void cb_arrival(int q);
    foreach (cb_lines[q][j]) begin
      automatic longint x = cb_lines[q][j];
      if (!cb_watch.exists(x)) continue;
      for (int i = cb_watch[x].size() - 1; i >= 0; i--) begin
        automatic int r = cb_watch[x][i];
        if (cb_req[r].t_done >= 0) begin
          cb_watch[x].delete(i);
          continue;
        end
        if (r == q || cb_req[r].port == cb_req[q].port || cb_req[r].seen_by == q) continue;
        cb_req[r].seen_by = q;
        if (cb_line_in(x, cb_order_lines[r])) begin
          cb_req[r].common_dyn += cb_weight(q);
        end else begin
          foreach (cb_lines[r][k]) if (cb_lines[r][k] == x) cb_own[r][k] += cb_weight(q);
        end
      end
    end
  endfunction

  // maxima of the environment models
  function automatic longint cb_snoop_max();
    return u_fabric.snoop_max;
  endfunction

  function automatic longint cb_trip_max();
    longint m = g_slice[0].u_mem.trip_max;
    if (g_slice[1].u_mem.trip_max > m) m = g_slice[1].u_mem.trip_max;
    if (g_slice[2].u_mem.trip_max > m) m = g_slice[2].u_mem.trip_max;
    if (g_slice[3].u_mem.trip_max > m) m = g_slice[3].u_mem.trip_max;
    return m;
  endfunction

  function automatic longint cb_write_wait();
    longint m = g_slice[0].u_mem.stall_max;
    if (g_slice[1].u_mem.stall_max > m) m = g_slice[1].u_mem.stall_max;
    if (g_slice[2].u_mem.stall_max > m) m = g_slice[2].u_mem.stall_max;
    if (g_slice[3].u_mem.stall_max > m) m = g_slice[3].u_mem.stall_max;
    return 8 * (m + 1);
  endfunction

  function automatic longint cb_pos(longint v);
    return v > 0 ? v : 0;
  endfunction

  // faulted snoops of a line live or in quarantine while the request is open, and its inbound
  // snoops in that time
  function automatic int cb_faulted(longint x, longint t0, longint now, longint s_max);
    int n = 0;
    if (!u_fabric.line_recs.exists(x)) return 0;
    foreach (u_fabric.line_recs[x][i]) begin
      automatic longint k = u_fabric.line_recs[x][i];
      automatic longint done;
      if (!u_fabric.osnp_rec.exists(k)) continue;
      if (u_fabric.osnp_rec[k].t_snoop > now || u_fabric.osnp_rec[k].t_snoop + CB_F < t0) continue;
      done = u_fabric.snoop_done(u_fabric.osnp_rec[k]);
      if (done < 0 ? now - u_fabric.osnp_rec[k].t_snoop > s_max : done - u_fabric.osnp_rec[k].t_snoop > s_max)
        n++;
    end
    return n;
  endfunction

  function automatic int cb_inbound(longint x, longint t0, longint now);
    int n = 0;
    if (!u_fabric.isnp_times.exists(x)) return 0;
    foreach (u_fabric.isnp_times[x][i])
      if (u_fabric.isnp_times[x][i] >= t0 && u_fabric.isnp_times[x][i] <= now) n++;
    return n;
  endfunction

  // the cycle by which the request must have its response, -1 while a tracker it waits for is
  // still held
  function automatic longint cb_deadline(int r, longint now, output string terms);
    longint s_max = cb_snoop_max();
    longint m_max = cb_trip_max();
    longint w_max = cb_write_wait();
    longint e = cb_pos(s_max - 64) + cb_pos(m_max - 160) + w_max;
    longint c = s_max + w_max + 64;
    longint rd = cb_req[r].write ? 0 : 2 * CB_YIELD_LIMIT + s_max + m_max + 64;
    longint t0 = cb_req[r].t_accept;
    longint start = cb_req[r].t_start;
    longint t_end = cb_req[r].t_done >= 0 ? cb_req[r].t_done : now;
    longint k_common = 0;
    longint i_common = 0;
    longint own = 0;
    longint own_best = -1;
    longint l;
    longint d;
    string best = "";
    foreach (cb_blockers[r][i]) begin
      automatic int q = cb_blockers[r][i];
      if (cb_req[q].t_done < 0) return -1;
      if (cb_req[q].t_done > start) start = cb_req[q].t_done;
    end
    foreach (cb_order_lines[r][k]) begin
      k_common += cb_faulted(cb_order_lines[r][k], t0, t_end, s_max);
      i_common += cb_inbound(cb_order_lines[r][k], t0, t_end);
    end
    foreach (cb_lines[r][j]) begin
      automatic longint x = cb_lines[r][j];
      automatic longint kf = 0;
      automatic longint inb = 0;
      automatic longint v;
      if (!cb_line_in(x, cb_order_lines[r])) begin
        kf = cb_faulted(x, t0, t_end, s_max);
        inb = cb_inbound(x, t0, t_end);
      end
      v = cb_own[r][j] * c + kf * CB_F + CB_INBOUND * inb;
      if (v > own_best) begin
        own_best = v;
        best = $sformatf("line %h: %0d requests ahead and its holder, %0d faulted snoops, %0d inbound snoops",
                         x, cb_own[r][j], kf, inb);
      end
    end
    if (own_best > 0) own = own_best;
    l = cb_req[r].timeout + 2000 + e + (cb_req[r].common + cb_req[r].common_dyn) * c + rd +
        k_common * CB_F + CB_INBOUND * i_common + own;
    d = start + l;
    terms = $sformatf("T %0d, S %0d, M %0d, W %0d, E %0d, C %0d, R %0d, n_order %0d write lines over %0d lines, %0d counted on those lines (%0d arrived later), %0d faulted and %0d inbound snoops there; %s; placed from %0d",
                      cb_req[r].timeout, s_max, m_max, w_max, e, c, rd, cb_req[r].n_order,
                      cb_order_lines[r].size(), cb_req[r].common + cb_req[r].common_dyn,
                      cb_req[r].common_dyn, k_common, i_common, best, start);
    if (cb_req[r].prev >= 0) begin
      automatic string prev_terms;
      automatic longint dp = cb_deadline(cb_req[r].prev, now, prev_terms);
      if (dp < 0) return -1;
      if (dp + cb_req[r].len + 1 > d) d = dp + cb_req[r].len + 1;
    end
    return d;
  endfunction

  function automatic longint cb_limit(int r);
    string terms;
    longint d = cb_deadline(r, cycle, terms);
    return d < 0 ? -1 : d - cb_req[r].t_start;
  endfunction

  function automatic void cb_show_terms(int r);
    string terms;
    void'(cb_deadline(r, cycle, terms));
    $display("  %s", terms);
  endfunction

  function automatic string cb_kind(int r);
    return $sformatf("port %0d %s ID %0d addr %h len %0d size %0d burst %0d user %h",
                     cb_req[r].port, cb_req[r].write ? "write" : "read", cb_req[r].id,
                     cb_req[r].addr, cb_req[r].len, cb_req[r].size, cb_req[r].burst,
                     cb_req[r].user);
  endfunction

  // what the request met on its lines, as the fabric and memory channels show it
  function automatic void cb_trace(int r, longint now);
    longint t0 = cb_req[r].t_accept;
    int faults = 0;
    int older = 0;
    int oldest = -1;
    $display("  %s, accepted at %0d, started at %0d, %0d cycles", cb_kind(r), t0,
             cb_req[r].t_start, cb_elapsed(r, now));
    if (cb_on) begin
      $display("  bound %0d", cb_limit(r));
      cb_show_terms(r);
    end

    // what was open ahead of it on its port and on its lines
    foreach (cb_open[q]) begin
      if (q >= r) break;
      if (cb_req[q].port == cb_req[r].port && cb_req[q].write && cb_req[q].checked) begin
        older++;
        if (oldest < 0) oldest = q;
      end
    end
    $display("  %0d older write bursts of its port still open%s", older,
             oldest < 0 ? "" : $sformatf(", the oldest accepted at %0d (%s)", cb_req[oldest].t_accept,
                                         cb_kind(oldest)));
    foreach (cb_open[q]) begin
      if (q == r || !cb_req[q].checked) continue;
      foreach (cb_lines[q][k])
        if (cb_line_in(cb_lines[q][k], cb_lines[r])) begin
          $display("  open on line %h: request %0d, %s, accepted at %0d", cb_lines[q][k], q,
                   cb_kind(q), cb_req[q].t_accept);
          break;
        end
    end
    foreach (cb_lines[r][i]) begin
      automatic longint x = cb_lines[r][i];
      automatic string s = $sformatf("  line %h slice %0d:", x, m_slice_of(x));
      if (u_fabric.snoop_times.exists(x))
        foreach (u_fabric.snoop_times[x][k])
          if (u_fabric.snoop_times[x][k] >= t0) s = {s, $sformatf(" snoop@%0d", u_fabric.snoop_times[x][k])};
      if (u_fabric.isnp_times.exists(x))
        foreach (u_fabric.isnp_times[x][k])
          if (u_fabric.isnp_times[x][k] >= t0) s = {s, $sformatf(" inbound@%0d", u_fabric.isnp_times[x][k])};
      if (u_fabric.answer_times.exists(x))
        foreach (u_fabric.answer_times[x][k])
          if (u_fabric.answer_times[x][k] >= t0)
            s = {s, $sformatf(" %s@%0d", u_fabric.answer_codes[x][k] ? "RELEASED" : "MISS",
                              u_fabric.answer_times[x][k])};
      if (u_fabric.mem_w_times.exists(x))
        foreach (u_fabric.mem_w_times[x][k])
          if (u_fabric.mem_w_times[x][k] >= t0) s = {s, $sformatf(" memW@%0d", u_fabric.mem_w_times[x][k])};
      $display("%s", s);
    end
    foreach (u_fabric.fault_log_t[k])
      if (u_fabric.fault_log_t[k] >= t0 - 2 * u_fabric.RESP_BOUND && u_fabric.fault_log_t[k] <= now) begin
        $display("  fabric fault kind %0d on line %h (slice %0d) at %0d", u_fabric.fault_log_kind[k],
                 u_fabric.fault_log_line[k],
                 u_fabric.fault_log_line[k] < 0 ? -1 : m_slice_of(u_fabric.fault_log_line[k]),
                 u_fabric.fault_log_t[k]);
        faults++;
      end
    faults += cb_mem_faults(0, t0, now) + cb_mem_faults(1, t0, now) + cb_mem_faults(2, t0, now) +
              cb_mem_faults(3, t0, now);
    $display("  faults from 2,048 cycles before its acceptance on: %0d", faults);
  endfunction

  function automatic int cb_mem_faults(int s, longint t0, longint now);
    int n = 0;
    case (s)
      0: foreach (g_slice[0].u_mem.err_log_t[k]) n += cb_mem_fault_at(0, g_slice[0].u_mem.err_log_t[k], g_slice[0].u_mem.err_log_line[k], t0, now);
      1: foreach (g_slice[1].u_mem.err_log_t[k]) n += cb_mem_fault_at(1, g_slice[1].u_mem.err_log_t[k], g_slice[1].u_mem.err_log_line[k], t0, now);
      2: foreach (g_slice[2].u_mem.err_log_t[k]) n += cb_mem_fault_at(2, g_slice[2].u_mem.err_log_t[k], g_slice[2].u_mem.err_log_line[k], t0, now);
      default: foreach (g_slice[3].u_mem.err_log_t[k]) n += cb_mem_fault_at(3, g_slice[3].u_mem.err_log_t[k], g_slice[3].u_mem.err_log_line[k], t0, now);
    endcase
    return n;
  endfunction

  function automatic int cb_mem_fault_at(int s, longint t, longint x, longint t0, longint now);
    if (t < t0 - 2 * u_fabric.RESP_BOUND || t > now) return 0;
    $display("  memory error on line %h (slice %0d) at %0d", x, s, t);
    return 1;
  endfunction

  // open requests past the request watchdog's limit
  function automatic void cb_show_overdue(longint limit);
    int n = 0;
    foreach (cb_open[r]) begin
      if (cb_req[r].write && cb_req[r].beats > 0) continue;
      if (cycle - cb_req[r].t_start <= limit) continue;
      if (n < 4) begin
        $display("request %0d open after %0d cycles:", r, cycle - cb_req[r].t_start);
        cb_trace(r, cycle);
      end
      n++;
    end
  endfunction

  // open requests past their bound, and completed ones that took longer
  function automatic int cb_scan(longint now);
    int n = 0;
    foreach (cb_open[r]) begin
      automatic longint limit;
      if (cb_req[r].write && cb_req[r].beats > 0) continue;
      if (now - cb_req[r].t_start <= cb_req[r].timeout + 2000) continue;
      limit = cb_limit(r);
      if (limit >= 0 && now - cb_req[r].t_start > limit) begin
        if (n < 4) begin
          $display("contention bound: request %0d open after %0d cycles, bound %0d", r,
                   now - cb_req[r].t_start, limit);
          cb_trace(r, now);
        end
        n++;
      end
    end
    return n;
  endfunction

  function automatic void cb_report();
    longint now = cycle;
    if (cb_longest < 0) begin
      $display("contention bound: no request completed");
      return;
    end
    $display("longest request %0d cycles, its contention bound %0d, timeout plus 2,000 %0d (%s)",
             cb_elapsed(cb_longest, now), cb_limit(cb_longest), cb_req[cb_longest].timeout + 2000,
             cb_kind(cb_longest));
    if (cb_tightest >= 0)
      $display("closest to its bound: %0d of %0d cycles (%s)", cb_elapsed(cb_tightest, now),
               cb_tightest_limit, cb_kind(cb_tightest));
    else
      $display("closest to its bound: no request took longer than the timeout plus 2,000");
    $display("requests over their contention bound %0d, over the timeout plus 2,000 %0d",
             cb_over, cb_over_uc4);
  endfunction

  // the watchdog of the contention tests, set from every open request's bound
  always @(negedge clk) begin
    if (cb_on && rst_n && cycle % 256 == 0) begin
      automatic int n = cb_scan(cycle);
      if (n > 0) fail($sformatf("contention bound: %0d requests open past their bound", n));
    end
    if (cb_on && cb_over > 0) fail($sformatf("contention bound: %0d requests took longer than their bound", cb_over));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cb_open.delete();
      cb_on_line.delete();
      cb_watch.delete();
      cb_out = '{default: '0};
    end
  end
