module bhm_tb_fabric
  import bhm_tb_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  longint                  i_cycle,

  input  logic [NSLICE-1:0]       i_osnp_valid,
  output logic [NSLICE-1:0]       o_osnp_ready,
  input  logic [NSLICE-1:0][1:0]  i_osnp_type,
  input  logic [NSLICE-1:0][41:0] i_osnp_addr,
  input  logic [NSLICE-1:0][15:0] i_osnp_tag,

  output logic [NSLICE-1:0]       o_cresp_valid,
  output logic [NSLICE-1:0][1:0]  o_cresp_resp,
  output logic [NSLICE-1:0][15:0] o_cresp_tag,

  output logic [NSLICE-1:0]       o_sdata_valid,
  output logic [NSLICE-1:0][15:0] o_sdata_tag,
  output logic [NSLICE-1:0][511:0] o_sdata_data,
  output logic [NSLICE-1:0][63:0] o_sdata_poison,

  output logic [NSLICE-1:0]       o_isnp_valid,
  input  logic [NSLICE-1:0]       i_isnp_ready,
  output logic [NSLICE-1:0]       o_isnp_type,
  output logic [NSLICE-1:0][41:0] o_isnp_addr,
  output logic [NSLICE-1:0][7:0]  o_isnp_tag,

  input  logic [NSLICE-1:0]       i_iresp_valid,
  input  logic [NSLICE-1:0]       i_iresp_resp,
  input  logic [NSLICE-1:0][7:0]  i_iresp_tag,

  // memory channels, observed for the inbound answer allowance
  input  logic [NSLICE-1:0]       i_mem_aw,
  input  logic [NSLICE-1:0][47:0] i_mem_awaddr,
  input  logic [NSLICE-1:0]       i_mem_w,
  input  logic [NSLICE-1:0]       i_mem_wait,
  input  logic [NSLICE-1:0]       i_mem_ar,
  input  logic [NSLICE-1:0][7:0]  i_mem_arid,
  input  logic [NSLICE-1:0][47:0] i_mem_araddr,
  input  logic [NSLICE-1:0]       i_mem_r,
  input  logic [NSLICE-1:0][7:0]  i_mem_rid
);

  typedef struct {
    int         tag;
    int         kind;
    longint     line;
    int         resp;
    longint     due;
    bit [511:0] data;
    bit [63:0]  poison;
    longint     t_snoop;
    bit         own;
    bit         with_data;
    bit         stray;
    bit         dup;
    longint     data_due;
    longint     rec;
  } cresp_t;

  typedef struct {
    int     kind;
    longint line;
    int     types;
    int     delay;
  } fault_t;

  typedef struct {
    longint     line;
    bit [511:0] data;
    bit [63:0]  poison;
    longint     due;
  } writeback_t;

  typedef struct {
    bit     inv;
    longint line;
    int     tag;
    longint t_req;
    longint t_valid;
    longint wait0;
    longint osnp_wait0;
    bit     settled;
  } isnp_t;

  // one outbound snoop as the bridge saw it, -1 for what has not arrived
  typedef struct {
    longint t_snoop;
    longint t_resp;
    longint t_data;
    bit     modified;
    int     kind;
    longint t_present;
    bit     faulted;
  } osnp_rec_t;

  typedef struct {
    longint t_ar;
    longint t_r;
  } mem_read_t;

  // snoop round trip from the osnp handshake to the response
  int       snp_latency = 40;
  int       snp_jitter = 0;
  int       sdata_delay_max = 0;
  int       osnp_stall = 0;
  // one line answered late, for head-of-line stalls
  longint   slow_line = -1;
  int       slow_latency = 0;
  int       isnp_limit = 64;
  // inbound answers that wait on a quarantine, a memory channel or outbound snoop channel held
  // low, or an outbound snoop answered after more than SNP_NOMINAL cycles get the allowance of
  // allowance()
  localparam int SNP_NOMINAL = 40;
  localparam int QUARANTINE_SLACK = 16;
  // a new SI or SRI of a line that was owned at an inbound handshake must wait for that answer
  bit       release_order = 1'b0;

  cresp_t   cq[NSLICE][$];
  cresp_t   dq[NSLICE][$];
  isnp_t    iq[NSLICE][$];
  isnp_t    outstanding[NSLICE][int];
  bit       answered[NSLICE][256];
  int       answer_resp[NSLICE][256];
  int       next_tag[NSLICE];
  int       answer_q[$][3];
  int       epoch;

  // faults, at most one per snoop. +fab_<kind>=n sets a rate per 1,000 snoops on the slices of the
  // mask +fab_slices, and inject() queues a directed fault that the first snoop it fits takes (line
  // -1 fits any line of the slice, types has a bit per snoop type, delay 0 draws one). kinds:
  // clean_inv answers CLEAN to an SRI or SI that would miss, duplicate sends the answer again delay
  // cycles later with its data, missing sends nothing, late sends the answer delay cycles after the
  // snoop, stray and stray_data send a beat whose tag was never issued, no_data sends MODIFIED
  // without its data, poison delivers the CPU line with poison marks (delay, if set, is the mask)
  // and window completes the answer between T and T + 256 cycles, where the slice may take it or
  // declare the timeout. Without +fab_contended a fault that fails a request is only applied where
  // the model has a single request that the snoop can serve. fab_check in the tests compares the
  // records and error counters with the model.
  localparam int F_WINDOW = F_KINDS;
  localparam int FAULT_KINDS = F_KINDS + 1;
  int       fault_rate[NSLICE][FAULT_KINDS];
  fault_t   force_q[NSLICE][$];
  longint   fault_count[FAULT_KINDS];
  longint   fault_t_snoop[FAULT_KINDS];
  bit       contended = $test$plusargs("fab_contended");
  // every applied fault: its kind, the snoop's line (-1 for a stray beat) and handshake
  int       fault_log_kind[$];
  longint   fault_log_line[$];
  longint   fault_log_t[$];
  // faults that fail a request, placed where several requests could have issued the snoop
  longint   fault_shared[FAULT_KINDS];
  int       last_fault;
  // an agent's write-back of a MODIFIED line accepted by the home node after the snoop and before
  // the answer, in this percentage of MODIFIED answers without a fault
  int       wb_race_pct = 0;
  longint   wb_race_count;
  writeback_t wb_q[NSLICE][$];
  // duplicates that arrived after their tracker had issued a newer snoop
  longint   last_issue[NSLICE][256];
  longint   dup_after_reuse;
  // the programmed snoop timeout, so that a late answer lands clearly after its declaration
  int       timeout_cycles = 512;
  localparam int RESP_BOUND = 1024;
  localparam int DECLARE_SLACK = 256;

  // figures
  longint   osnp_count[3];
  longint   cresp_count[3];
  longint   isnp_count;
  longint   isnp_late;
  longint   isnp_max;
  longint   isnp_released;
  longint   line_snoops[longint];
  longint   line_srs[longint];
  // per line: outbound snoop and inbound handshakes, inbound answers and their codes, memory
  // write data handshakes
  longint   snoop_times[longint][$];
  longint   isnp_times[longint][$];
  longint   answer_times[longint][$];
  int       answer_codes[longint][$];
  longint   mem_w_times[longint][$];
  // inbound answer cycles of each slice, the last 4,096
  longint   answer_log[NSLICE][$];
  longint   isnp_over;
  longint   isnp_max_allow;
  longint   isnp_quarantined;
  longint   isnp_extended;
  longint   release_order_checked;
  // fabric rule 7: answers with an outbound snoop of their line sent after their handshake, and
  // those of them sent while that snoop was still unanswered
  longint   order_checked;
  longint   order_violations;

  // longest complete answer of a snoop without a fault, from the cycle its valid was presented
  longint   snoop_max;
  longint   osnp_since[NSLICE];
  bit       osnp_waiting[NSLICE];

  // observed history for the allowance
  osnp_rec_t osnp_rec[longint];
  longint   line_recs[longint][$];
  longint   next_rec;
  longint   mem_wait_count[NSLICE];
  longint   osnp_wait_count[NSLICE];
  longint   mw_line_q[NSLICE][$];
  longint   mw_aw_time_q[NSLICE][$];
  longint   mw_time_q[NSLICE][$];
  longint   mem_w_time[longint];
  longint   mem_w_count[longint];
  longint   mr_line[NSLICE][256];
  longint   mr_t_ar[NSLICE][256];
  bit       mr_open[NSLICE][256];
  mem_read_t mem_reads[longint][$];

  // agent programs: 0 idle, 1 random over pool, 2 flag-after-data over the port streams
  int       agent_mode[NAGENT];
  int       agent_think = 20;
  int       store_pct = 30;
  int       evict_pct = 10;
  longint   pool[$];
  longint   stream[NPORT][$];
  longint   agent_ops[NAGENT];
  int       flag_reach = 160;
  bit       trace = $test$plusargs("trace");

  bhm_tb_rng rng = new(RNG_FABRIC);

  function automatic bit chance(int percent);
    return rng.chance(percent);
  endfunction

  import "DPI-C" function int m_fab_can_fail(input int kind, input longint line);
  import "DPI-C" function int m_fab_candidates(input int kind, input longint line);
  import "DPI-C" function void m_fab_window(input int slice, input int kind, input longint line,
                                            input int modified);
  import "DPI-C" function void m_fab_writeback(input longint line, input bit [511:0] data,
                                               input longint poison);
  import "DPI-C" function void m_fab_report();
  import "DPI-C" function void m_fab_fail(input int slice, input int kind, input longint line,
                                          input int code);
  import "DPI-C" function void m_fab_stray(input int slice, input int count);
  import "DPI-C" function void m_fab_lost(input longint line);
  import "DPI-C" function void m_fab_late_modified(input longint line);
  import "DPI-C" function void m_fab_poison(input longint line, input longint mask);
  import "DPI-C" function void m_rec_seen(input int info, input longint addr);
  import "DPI-C" function void m_rec_final(input int overflow, input longint clean_inv,
                                           input longint timeout, input longint stray,
                                           input longint refresh, input longint rpoison);
  import "DPI-C" function longint m_longest(input int port);

  function automatic void record_seen(int info, longint addr);
    m_rec_seen(info, addr);
  endfunction

  function automatic void records_final(int overflow, longint counts[5]);
    m_rec_final(overflow, counts[0], counts[1], counts[2], counts[3], counts[4]);
  endfunction

  function automatic longint longest(int port);
    return m_longest(port);
  endfunction

  function automatic void report();
    m_fab_report();
  endfunction

  function automatic void inject(int kind, longint line, int delay = 0, int types = 7, int s = -1);
    fault_t f;
    f.kind = kind;
    f.line = line;
    f.types = types;
    f.delay = delay;
    if (s < 0) s = m_slice_of(line);
    force_q[s].push_back(f);
  endfunction

  // a kind is enabled when its rate is set on any slice
  function automatic bit kind_enabled(int kind);
    for (int s = 0; s < NSLICE; s++) if (fault_rate[s][kind] > 0) return 1'b1;
    return 1'b0;
  endfunction

  // slices that hold a line of the agents' pool, every slice when there is no pool. the random
  // tests start their coherent requests on the pool's lines and the agents own only those, so a
  // slice without one may never see a snoop, and never a MODIFIED answer
  function automatic bit [NSLICE-1:0] pool_slices();
    bit [NSLICE-1:0] slices = '0;
    if (pool.size() == 0) return '1;
    foreach (pool[i]) slices[m_slice_of(pool[i])] = 1'b1;
    return slices;
  endfunction

  // one directed fault of every enabled kind ahead of random traffic, so that no seed leaves a
  // kind unapplied, each on a slice of the pool where its rate is set. a test that queues its
  // faults itself rather than setting rates names its kinds with a bit each in kinds
  function automatic void inject_every_kind(bit [FAULT_KINDS-1:0] kinds = '0);
    bit [NSLICE-1:0] reach = pool_slices();
    for (int k = 1; k < FAULT_KINDS; k++) begin
      automatic bit queued = 1'b0;
      if (!kind_enabled(k) && !kinds[k]) continue;
      for (int i = 0; i < NSLICE && !queued; i++) begin
        automatic int s = (k + i) % NSLICE;
        if (reach[s] && (fault_rate[s][k] > 0 || kinds[k])) begin
          inject(k, -1, 0, k == F_CLEAN_INV ? 6 : 7, s);
          queued = 1'b1;
        end
      end
      // left to the random phase, whose check that every enabled kind was applied still holds
      if (!queued)
        $display("fabric fault kind %0d: no slice of the pool has its rate, no directed fault queued",
                 k);
    end
  endfunction

  // directed faults queued for a line and not applied, removed
  function automatic int drop_faults(longint line);
    int n = 0;
    int s = m_slice_of(line);
    for (int i = force_q[s].size() - 1; i >= 0; i--)
      if (force_q[s][i].line == line) begin
        force_q[s].delete(i);
        n++;
      end
    return n;
  endfunction

  // inbound answers of a slice valid in cycles t0 to t1 - 1
  function automatic int answers_between(int s, longint t0, longint t1);
    int n = 0;
    foreach (answer_log[s][i]) if (answer_log[s][i] >= t0 && answer_log[s][i] < t1) n++;
    return n;
  endfunction

  function automatic bit faults_pending();
    for (int s = 0; s < NSLICE; s++)
      if (force_q[s].size() > 0 || cq[s].size() > 0 || dq[s].size() > 0 || wb_q[s].size() > 0)
        return 1'b1;
    return 1'b0;
  endfunction

  // a fault that fails a request needs a request of the model that the snoop can serve, and a
  // single one unless +fab_contended
  function automatic bit can_fail(cresp_t c);
    if (contended) return m_fab_candidates(c.kind, c.line) > 0;
    return m_fab_can_fail(c.kind, c.line) != 0;
  endfunction

  function automatic bit fails_request(int kind);
    return kind == F_CLEAN_INV || kind == F_MISSING || kind == F_LATE || kind == F_NO_DATA ||
           kind == F_WINDOW;
  endfunction

  function automatic bit fits(int kind, cresp_t c);
    case (kind)
      F_CLEAN_INV: return c.kind != 0 && c.resp == 0 && can_fail(c);
      F_MISSING:   return c.resp != 2 && can_fail(c);
      F_LATE:      return can_fail(c);
      F_NO_DATA:   return c.resp == 2 && can_fail(c);
      F_POISON:    return c.resp == 2;
      F_WINDOW:    return can_fail(c);
      default:     return 1'b1;
    endcase
  endfunction

  function automatic int random_delay(int kind, int lat);
    int late_min = timeout_cycles + DECLARE_SLACK + 1;
    case (kind)
      F_DUPLICATE:
        return chance(50) || lat > RESP_BOUND - 300 ? sdata_delay_max + 2 + rng.next() % 8
                                                    : 60 + rng.next() % (RESP_BOUND - 160 - lat);
      F_LATE: return late_min + rng.next() % (RESP_BOUND - 20 - late_min);
      // the whole answer, a data beat included, completes between T + 1 and T + 252
      F_WINDOW: begin
        automatic int span = DECLARE_SLACK - 4 - sdata_delay_max;
        if (chance(10)) return timeout_cycles + 1;
        if (chance(10)) return timeout_cycles + span;
        return timeout_cycles + 1 + rng.next() % span;
      end
      default: return 1 + rng.next() % 50;
    endcase
  endfunction

  function automatic int stray_tag();
    return (rng.next() % 256) << 8 | (bhm_pkg::NUM_TRK + rng.next() % (256 - bhm_pkg::NUM_TRK));
  endfunction

  // apply at most one fault to a snoop at its handshake; returns 0 when no answer is to be sent
  function automatic bit apply_fault(int s, ref cresp_t c);
    int kind = F_NONE;
    int delay = 0;
    cresp_t e;
    for (int i = 0; i < force_q[s].size(); i++) begin
      automatic fault_t f = force_q[s][i];
      // with +fab_contended a directed fault for any line waits for a snoop of a contended line
      if ((f.line < 0 || f.line == c.line) && f.types[c.kind] && fits(f.kind, c) &&
          !(contended && f.line < 0 && fails_request(f.kind) && m_fab_candidates(c.kind, c.line) < 2)) begin
        kind = f.kind;
        delay = f.delay != 0 ? f.delay : random_delay(f.kind, int'(c.due - c.t_snoop));
        force_q[s].delete(i);
        break;
      end
    end
    last_fault = F_NONE;
    if (kind == F_NONE)
      for (int k = 1; k < FAULT_KINDS; k++)
        if (fault_rate[s][k] > 0 && int'(rng.next() % 1000) < fault_rate[s][k] && fits(k, c)) begin
          kind = k;
          delay = random_delay(k, int'(c.due - c.t_snoop));
          break;
        end
    if (kind == F_NONE) return 1'b1;
    last_fault = kind;
    fault_count[kind]++;
    fault_log_kind.push_back(kind);
    fault_log_line.push_back(c.line);
    fault_log_t.push_back(c.t_snoop);
    fault_t_snoop[kind] = c.t_snoop;
    if (fails_request(kind) && m_fab_candidates(c.kind, c.line) > 1)
      fault_shared[kind]++;
    if (trace)
      $display("%0d slice %0d fault %0d on line %h tag %h delay %0d", i_cycle, s, kind, c.line,
               c.tag, delay);
    case (kind)
      F_CLEAN_INV: begin
        c.resp = 1;
        c.own = 1'b0;
        m_fab_fail(s, c.kind, c.line, 6);
      end
      F_DUPLICATE: begin
        e = c;
        e.due = c.due + delay;
        e.own = 1'b0;
        e.dup = 1'b1;
        cq[s].push_back(e);
        m_fab_stray(s, c.resp == 2 ? 2 : 1);
      end
      F_MISSING: begin
        m_fab_fail(s, c.kind, c.line, 7);
        return 1'b0;
      end
      F_LATE: begin
        c.due = c.t_snoop + delay;
        c.own = 1'b0;
        m_fab_fail(s, c.kind, c.line, 7);
        if (c.resp == 2) m_fab_late_modified(c.line);
      end
      F_NO_DATA: begin
        c.with_data = 1'b0;
        c.own = 1'b0;
        m_fab_fail(s, c.kind, c.line, 7);
        m_fab_lost(c.line);
      end
      F_WINDOW: begin
        // either the response or, for MODIFIED, its data beat alone lands in the window
        if (c.resp == 2 && chance(50)) c.data_due = c.t_snoop + delay;
        else c.due = c.t_snoop + delay;
        c.own = 1'b0;
        m_fab_window(s, c.kind, c.line, int'(c.resp == 2));
      end
      F_POISON: begin
        automatic bit [63:0] mask = {rng.next(), rng.next()};
        if (delay != 0) mask = 64'(delay);
        c.poison |= mask;
        m_fab_poison(c.line, mask);
      end
      F_STRAY: begin
        e.tag = stray_tag();
        e.resp = rng.next() % 3;
        e.due = i_cycle + 1 + (delay > 0 ? delay : 1);
        e.t_snoop = i_cycle;
        e.own = 1'b0;
        e.with_data = 1'b0;
        e.stray = 1'b1;
        e.kind = 0;
        e.line = -1;
        e.rec = -1;
        cq[s].push_back(e);
        m_fab_stray(s, 1);
      end
      F_STRAY_DATA: begin
        e.tag = stray_tag();
        e.data = {16{rng.next()}};
        e.poison = '0;
        e.due = i_cycle + 1 + (delay > 0 ? delay : 1);
        e.t_snoop = i_cycle;
        e.stray = 1'b1;
        e.line = -1;
        e.rec = -1;
        dq[s].push_back(e);
        m_fab_stray(s, 1);
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  function automatic void check_bound(int s, cresp_t c, string what);
    if (!c.stray && i_cycle + 1 - c.t_snoop > RESP_BOUND)
      m_fail($sformatf("fabric model: slice %0d %s for tag %h %0d cycles after its snoop", s, what,
                       c.tag, i_cycle + 1 - c.t_snoop));
  endfunction

  function automatic longint mem_writes_of(longint line);
    return mem_w_count.exists(line) ? mem_w_count[line] : 0;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // complete answer of an outbound snoop, -1 while incomplete
  function automatic longint snoop_done(osnp_rec_t r);
    if (r.t_resp < 0) return -1;
    if (!r.modified) return r.t_resp;
    return r.t_data < 0 ? -1 : max2(r.t_resp, r.t_data);
  endfunction

  // return of the first memory read of the line presented after the snoop, 0 if there was none and
  // now if it is still outstanding
  function automatic longint spec_return(int s, longint line, longint t_snoop, longint now);
    longint t = 0;
    longint t_ar = -1;
    if (mem_reads.exists(line))
      foreach (mem_reads[line][i])
        if (mem_reads[line][i].t_ar >= t_snoop && (t_ar < 0 || mem_reads[line][i].t_ar < t_ar)) begin
          t_ar = mem_reads[line][i].t_ar;
          t = mem_reads[line][i].t_r;
        end
    for (int id = 0; id < 256; id++)
      if (mr_open[s][id] && mr_line[s][id] == line && mr_t_ar[s][id] >= t_snoop &&
          (t_ar < 0 || mr_t_ar[s][id] < t_ar)) begin
        t_ar = mr_t_ar[s][id];
        t = now;
      end
    return t;
  endfunction

  // cycles allowed from the handshake of an inbound snoop to its answer at t_ans: 64, extended to
  // 64 after the end of a quarantine met by the wait, plus every cycle with the slice's memory AW
  // or W held, plus every cycle with its outbound snoop held, plus every cycle by which an
  // overlapping outbound answer of the line exceeded 40. The home node model and this model hold a
  // ready low only where a test sets a stall, so only those stalls are counted
  function automatic longint allowance(int s, isnp_t e, longint t_ans, output bit quarantine);
    longint q_end = -1;
    longint extra = mem_wait_count[s] - e.wait0 + osnp_wait_count[s] - e.osnp_wait0;
    quarantine = 1'b0;
    if (line_recs.exists(e.line))
      foreach (line_recs[e.line][i]) begin
        automatic osnp_rec_t r = osnp_rec[line_recs[e.line][i]];
        automatic longint done = snoop_done(r);
        automatic bit late = done < 0 ? t_ans - r.t_snoop > timeout_cycles :
                                        done - r.t_snoop > timeout_cycles;
        if (late) begin
          automatic longint q = max2(r.t_snoop + RESP_BOUND,
                                     spec_return(s, e.line, r.t_snoop, t_ans)) + QUARANTINE_SLACK;
          if (t_ans >= r.t_snoop + timeout_cycles && e.t_valid <= q && q > q_end) q_end = q;
        end else begin
          automatic longint t_end = done < 0 ? t_ans : done;
          if (t_end >= e.t_valid && r.t_snoop <= t_ans && t_end - r.t_snoop > SNP_NOMINAL)
            extra += t_end - r.t_snoop - SNP_NOMINAL;
        end
      end
    if (q_end > e.t_valid) begin
      quarantine = 1'b1;
      extra += q_end - e.t_valid;
    end
    return isnp_limit + extra;
  endfunction

  function automatic void note_answer(longint rec);
    longint done = snoop_done(osnp_rec[rec]);
    if (done >= 0 && !osnp_rec[rec].faulted && done - osnp_rec[rec].t_present > snoop_max)
      snoop_max = done - osnp_rec[rec].t_present;
  endfunction

  // no outbound snoop of the line is open
  function automatic bit line_settled(longint line);
    if (!line_recs.exists(line) || line_recs[line].size() == 0) return 1'b0;
    foreach (line_recs[line][i])
      if (snoop_done(osnp_rec[line_recs[line][i]]) < 0) return 1'b0;
    return 1'b1;
  endfunction

  // fabric rule 7: an outbound snoop of the line whose handshake lies between the inbound handshake
  // and the answer was sent while the inbound snoop was open, so the slice must wait for its
  // answer, or for the quarantine after its timeout, before it decides the inbound answer. An
  // answer sent while such a snoop is still unanswered, and inside the response bound, was decided
  // ahead of the snoop and reaches the fabric behind it
  function automatic void check_answer_order(int s, int tag, isnp_t e, longint t_ans, int resp);
    bit seen = 1'b0;
    if (!line_recs.exists(e.line)) return;
    foreach (line_recs[e.line][i]) begin
      automatic osnp_rec_t r = osnp_rec[line_recs[e.line][i]];
      if (r.t_snoop <= e.t_valid || r.t_snoop >= t_ans) continue;
      seen = 1'b1;
      if ((r.t_resp < 0 || r.t_resp >= t_ans) && t_ans - r.t_snoop < RESP_BOUND) begin
        order_violations++;
        m_fail($sformatf("slice %0d: inbound answer %s to line %h (tag %0d, handshake at cycle %0d) was sent at cycle %0d behind an outbound %s of the line sent at cycle %0d and not yet answered (fabric rule 7)",
                         s, resp ? "RELEASED" : "MISS", e.line, tag, e.t_valid, t_ans,
                         r.kind == 0 ? "SR" : r.kind == 1 ? "SRI" : "SI", r.t_snoop));
      end
    end
    if (seen) order_checked++;
  endfunction

  function automatic void record_snoop(int s, ref cresp_t c);
    osnp_rec_t r;
    r.t_snoop = i_cycle;
    r.t_resp = -1;
    r.t_data = -1;
    r.modified = 1'b0;
    r.kind = c.kind;
    r.t_present = osnp_since[s];
    r.faulted = 1'b0;
    c.rec = next_rec;
    osnp_rec[next_rec] = r;
    if (line_recs.exists(c.line))
      while (line_recs[c.line].size() > 0 && osnp_rec[line_recs[c.line][0]].t_snoop < i_cycle - 4 * RESP_BOUND) begin
        osnp_rec.delete(line_recs[c.line][0]);
        void'(line_recs[c.line].pop_front());
      end
    line_recs[c.line].push_back(next_rec);
    next_rec++;
    // an SI or SRI may not pass the answer to an inbound snoop that found the line owned
    if (release_order && c.kind != 0)
      foreach (outstanding[s][t])
        if (outstanding[s][t].line == c.line && outstanding[s][t].t_valid >= 0 && outstanding[s][t].settled)
          m_fail($sformatf("slice %0d: %s of line %h reached the fabric at cycle %0d before the answer to the inbound snoop (tag %0d) that found the line owned",
                           s, c.kind == 1 ? "SRI" : "SI", c.line, i_cycle, t));
  endfunction

  initial begin
    int rate;
    int mask = 4'hf;
    string names[FAULT_KINDS] = '{"", "fab_clean_inv", "fab_duplicate", "fab_missing", "fab_late",
                                  "fab_stray", "fab_stray_data", "fab_no_data", "fab_poison",
                                  "fab_window"};
    void'($value$plusargs("fab_slices=%d", mask));
    for (int k = 1; k < FAULT_KINDS; k++)
      if ($value$plusargs({names[k], "=%d"}, rate))
        for (int s = 0; s < NSLICE; s++) if (mask[s]) fault_rate[s][k] = rate;
  end

  // queue an inbound snoop and wait for its answer; returns 0 if a reset intervened
  task automatic inbound(longint line, bit inv, output int resp, output bit ok);
    int s = m_slice_of(line);
    int my_epoch = epoch;
    isnp_t e;
    int tag = -1;
    ok = 1'b0;
    resp = 0;
    while (tag < 0) begin
      for (int i = 0; i < 256; i++) begin
        int t = (next_tag[s] + i) % 256;
        if (!outstanding[s].exists(t) && !answered[s][t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(posedge i_clk);
    end
    next_tag[s] = (tag + 1) % 256;
    e.inv = inv;
    e.line = line;
    e.tag = tag;
    e.t_req = i_cycle;
    e.t_valid = -1;
    outstanding[s][tag] = e;
    iq[s].push_back(e);
    while (!answered[s][tag]) begin
      @(posedge i_clk);
      if (epoch != my_epoch) return;
    end
    answered[s][tag] = 1'b0;
    resp = answer_resp[s][tag];
    ok = 1'b1;
  endtask

  // an inbound READ that no agent asked for, which the fabric may send for any line; returns ok
  // low if an inbound snoop of the line was already outstanding or a reset intervened
  task automatic probe(longint line, output int resp, output bit ok);
    ok = 1'b0;
    resp = 0;
    if (m_isnp_probe(line) == 0) return;
    inbound(line, 1'b0, resp, ok);
  endtask

  task automatic agent_op(int agent, longint line, int op);
    int code;
    int resp;
    bit ok;
    int my_epoch = epoch;
    forever begin
      if (epoch != my_epoch || !i_rst_n) return;
      code = m_agent_access(agent, line, op);
      if (code == ACC_DONE) break;
      if (code == ACC_BUSY) begin
        repeat (2) @(posedge i_clk);
        continue;
      end
      inbound(line, code == ACC_NEED_INV, resp, ok);
      if (!ok) return;
    end
    agent_ops[agent]++;
  endtask

  // slice side
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_osnp_ready  <= '0;
      o_cresp_valid <= '0;
      o_sdata_valid <= '0;
      o_isnp_valid  <= '0;
      for (int s = 0; s < NSLICE; s++) begin
        cq[s].delete();
        dq[s].delete();
        iq[s].delete();
        force_q[s].delete();
        wb_q[s].delete();
        outstanding[s].delete();
        for (int t = 0; t < 256; t++) answered[s][t] = 1'b0;
        mw_line_q[s].delete();
        mw_aw_time_q[s].delete();
        mw_time_q[s].delete();
        for (int t = 0; t < 256; t++) mr_open[s][t] = 1'b0;
      end
      line_recs.delete();
      osnp_rec.delete();
      answer_q.delete();
      epoch++;
    end else begin
      for (int s = 0; s < NSLICE; s++) begin
        // memory channels
        if (i_mem_wait[s]) mem_wait_count[s]++;
        if (i_osnp_valid[s] && !o_osnp_ready[s]) osnp_wait_count[s]++;
        if (i_mem_aw[s]) begin
          mw_line_q[s].push_back(longint'(i_mem_awaddr[s] >> 6));
          mw_aw_time_q[s].push_back(i_cycle);
        end
        if (i_mem_w[s]) mw_time_q[s].push_back(i_cycle);
        while (mw_line_q[s].size() > 0 && mw_time_q[s].size() > 0) begin
          automatic longint line = mw_line_q[s].pop_front();
          mem_w_time[line] = max2(mw_aw_time_q[s].pop_front(), mw_time_q[s].pop_front());
          mem_w_times[line].push_back(mem_w_time[line]);
          mem_w_count[line] = mem_writes_of(line) + 1;
        end
        if (i_mem_r[s] && mr_open[s][i_mem_rid[s]]) begin
          automatic mem_read_t m;
          m.t_ar = mr_t_ar[s][i_mem_rid[s]];
          m.t_r = i_cycle;
          mem_reads[mr_line[s][i_mem_rid[s]]].push_back(m);
          if (mem_reads[mr_line[s][i_mem_rid[s]]].size() > 16)
            void'(mem_reads[mr_line[s][i_mem_rid[s]]].pop_front());
          mr_open[s][i_mem_rid[s]] = 1'b0;
        end
        if (i_mem_ar[s]) begin
          mr_line[s][i_mem_arid[s]] = longint'(i_mem_araddr[s] >> 6);
          mr_t_ar[s][i_mem_arid[s]] = i_cycle;
          mr_open[s][i_mem_arid[s]] = 1'b1;
        end
        for (int i = wb_q[s].size() - 1; i >= 0; i--)
          if (wb_q[s][i].due <= i_cycle) begin
            m_fab_writeback(wb_q[s][i].line, wb_q[s][i].data, wb_q[s][i].poison);
            wb_q[s].delete(i);
          end
        if (i_osnp_valid[s]) begin
          if (!osnp_waiting[s]) osnp_since[s] = i_cycle;
          osnp_waiting[s] = !o_osnp_ready[s];
        end else begin
          osnp_waiting[s] = 1'b0;
        end
        // outbound snoops are ordered ahead of inbound answers of the same cycle
        if (i_osnp_valid[s] && o_osnp_ready[s]) begin
          cresp_t c;
          longint poison;
          automatic int lat = snp_latency + (snp_jitter > 0 ? rng.next() % snp_jitter : 0);
          if (i_osnp_type[s] == 2'd3)
            m_fail($sformatf("slice %0d outbound snoop with reserved type 3", s));
          if (longint'(i_osnp_addr[s]) == slow_line) lat = slow_latency;
          c.tag = int'(i_osnp_tag[s]);
          c.resp = m_osnp(s, int'(i_osnp_type[s]), longint'(i_osnp_addr[s]), c.data, poison);
          c.poison = poison;
          c.due = i_cycle + lat;
          c.kind = int'(i_osnp_type[s]);
          c.line = longint'(i_osnp_addr[s]);
          c.t_snoop = i_cycle;
          c.own = c.kind != 0;
          c.with_data = c.resp == 2;
          c.stray = 1'b0;
          c.dup = 1'b0;
          c.data_due = -1;
          record_snoop(s, c);
          last_issue[s][c.tag % 256] = i_cycle;
          osnp_count[i_osnp_type[s] % 3]++;
          if (line_snoops.exists(longint'(i_osnp_addr[s]))) line_snoops[longint'(i_osnp_addr[s])]++;
          else line_snoops[longint'(i_osnp_addr[s])] = 1;
          if (i_osnp_type[s] == 2'd0)
            line_srs[longint'(i_osnp_addr[s])] = (line_srs.exists(longint'(i_osnp_addr[s])) ?
                                                  line_srs[longint'(i_osnp_addr[s])] : 0) + 1;
          snoop_times[longint'(i_osnp_addr[s])].push_back(i_cycle);
          if (apply_fault(s, c)) cq[s].push_back(c);
          if (last_fault != F_NONE) osnp_rec[c.rec].faulted = 1'b1;
          if (wb_race_pct > 0 && last_fault == F_NONE && c.resp == 2 && c.due - c.t_snoop > 2 &&
              chance(wb_race_pct)) begin
            automatic writeback_t w;
            w.line = c.line;
            w.data = c.data;
            w.poison = c.poison;
            // taken before the edge at which the bridge samples the answer
            w.due = c.t_snoop + longint'(rng.next() % (c.due - c.t_snoop - 1));
            wb_q[s].push_back(w);
            wb_race_count++;
          end
          cresp_count[c.resp]++;
          if (trace)
            $display("%0d slice %0d osnp %0d line %h tag %h -> %0d due %0d", i_cycle, s,
                     i_osnp_type[s], i_osnp_addr[s], i_osnp_tag[s], c.resp, c.due);
        end
        if (o_isnp_valid[s] && i_isnp_ready[s]) begin
          if (trace)
            $display("%0d slice %0d isnp %s line %h tag %0d", i_cycle, s,
                     iq[s][0].inv ? "INVALIDATE" : "READ", iq[s][0].line, iq[s][0].tag);
          outstanding[s][iq[s][0].tag].t_valid = i_cycle;
          outstanding[s][iq[s][0].tag].wait0 = mem_wait_count[s];
          outstanding[s][iq[s][0].tag].osnp_wait0 = osnp_wait_count[s];
          outstanding[s][iq[s][0].tag].settled = line_settled(iq[s][0].line);
          isnp_times[iq[s][0].line].push_back(i_cycle);
          void'(iq[s].pop_front());
        end
        if (i_iresp_valid[s]) begin
          answer_q.push_back({s, int'(i_iresp_tag[s]), int'(i_iresp_resp[s])});
        end

        // responses, one per cycle and channel
        begin
          automatic int pick = -1;
          for (int i = 0; i < cq[s].size(); i++)
            if (cq[s][i].due <= i_cycle + 1 && (pick < 0 || cq[s][i].due < cq[s][pick].due)) pick = i;
          o_cresp_valid[s] <= pick >= 0;
          if (pick >= 0) begin
            automatic cresp_t c = cq[s][pick];
            o_cresp_resp[s] <= 2'(c.resp);
            o_cresp_tag[s]  <= 16'(c.tag);
            cq[s].delete(pick);
            check_bound(s, c, "response");
            if (c.dup && last_issue[s][c.tag % 256] > c.t_snoop) dup_after_reuse++;
            if (c.own) m_own_answer(c.line, i_cycle + 1);
            if (!c.dup && c.rec >= 0 && osnp_rec.exists(c.rec) && osnp_rec[c.rec].t_resp < 0) begin
              osnp_rec[c.rec].t_resp = i_cycle + 1;
              osnp_rec[c.rec].modified = c.resp == 2;
              note_answer(c.rec);
            end
            if (c.with_data) begin
              if (c.data_due >= 0) c.due = c.data_due;
              else c.due = i_cycle + 1 + (sdata_delay_max > 0 ? rng.next() % (sdata_delay_max + 1) : 0);
              if (c.due - c.t_snoop > RESP_BOUND) c.due = c.t_snoop + RESP_BOUND;
              dq[s].push_back(c);
            end
          end
        end
        begin
          automatic int pick = -1;
          for (int i = 0; i < dq[s].size(); i++)
            if (dq[s][i].due <= i_cycle + 1 && (pick < 0 || dq[s][i].due < dq[s][pick].due)) pick = i;
          o_sdata_valid[s] <= pick >= 0;
          if (pick >= 0) begin
            check_bound(s, dq[s][pick], "data beat");
            if (!dq[s][pick].dup && dq[s][pick].rec >= 0 && osnp_rec.exists(dq[s][pick].rec) &&
                osnp_rec[dq[s][pick].rec].t_data < 0)
            begin
              osnp_rec[dq[s][pick].rec].t_data = i_cycle + 1;
              note_answer(dq[s][pick].rec);
            end
            o_sdata_tag[s]    <= 16'(dq[s][pick].tag);
            o_sdata_data[s]   <= dq[s][pick].data;
            o_sdata_poison[s] <= dq[s][pick].poison;
            dq[s].delete(pick);
          end
        end
        if (iq[s].size() > 0) begin
          o_isnp_valid[s] <= 1'b1;
          o_isnp_type[s]  <= iq[s][0].inv;
          o_isnp_addr[s]  <= 42'(iq[s][0].line);
          o_isnp_tag[s]   <= 8'(iq[s][0].tag);
        end else begin
          o_isnp_valid[s] <= 1'b0;
        end
        o_osnp_ready[s] <= !chance(osnp_stall);
      end
    end
  end

  // inbound answers are taken after every handshake of their edge, so that a memory write of the
  // same edge is seen first
  always @(negedge i_clk) begin
    while (answer_q.size() > 0) begin
      automatic int s = answer_q[0][0];
      automatic int t = answer_q[0][1];
      automatic int resp = answer_q[0][2];
      void'(answer_q.pop_front());
      if (!outstanding[s].exists(t) || outstanding[s][t].t_valid < 0) begin
        m_fail($sformatf("slice %0d inbound answer with tag %0d that is not outstanding", s, t));
      end else begin
        automatic longint lat = i_cycle - 1 - outstanding[s][t].t_valid;
        automatic bit quarantine;
        automatic longint allow = allowance(s, outstanding[s][t], i_cycle - 1, quarantine);
        isnp_count++;
        if (quarantine) isnp_quarantined++;
        if (allow > isnp_limit) isnp_extended++;
        if (lat > isnp_max) begin
          isnp_max = lat;
          isnp_max_allow = allow;
        end
        if (lat > isnp_limit) isnp_late++;
        if (lat > allow) begin
          isnp_over++;
          $display("inbound snoop slice %0d tag %0d line %h answered %0d cycles after its handshake, allowance %0d",
                   s, t, outstanding[s][t].line, lat, allow);
        end
        if (resp != 0) isnp_released++;
        check_answer_order(s, t, outstanding[s][t], i_cycle - 1, resp);
        answer_times[outstanding[s][t].line].push_back(i_cycle - 1);
        answer_codes[outstanding[s][t].line].push_back(resp);
        answer_log[s].push_back(i_cycle - 1);
        if (answer_log[s].size() > 4096) void'(answer_log[s].pop_front());
        if (trace)
          $display("%0d slice %0d iresp %s tag %0d line %h after %0d", i_cycle - 1, s,
                   resp ? "RELEASED" : "MISS", t, outstanding[s][t].line, lat);
        m_isnp_answer(outstanding[s][t].line, resp);
        answered[s][t] = 1'b1;
        answer_resp[s][t] = resp;
        outstanding[s].delete(t);
      end
    end
  end

  // agents
  for (genvar a = 0; a < NAGENT; a++) begin : g_agent
    bhm_tb_rng agent_rng = new(RNG_AGENT + a);

    initial begin
      forever begin
        @(posedge i_clk);
        if (!i_rst_n || agent_mode[a] == 0) continue;
        repeat (1 + agent_rng.next() % (agent_think + 1)) @(posedge i_clk);
        if (!i_rst_n) continue;
        if (agent_mode[a] == 1 && pool.size() > 0) begin
          automatic longint line = pool[agent_rng.next() % pool.size()];
          automatic int r = agent_rng.next() % 100;
          automatic int op = r < store_pct ? OP_STORE : (r < store_pct + evict_pct ? OP_EVICT : OP_LOAD);
          agent_op(a, line, op);
        end else if (agent_mode[a] == 2) begin
          automatic int p = agent_rng.next() % NPORT;
          automatic int n = stream[p].size();
          if (n > 8) begin
            // a line in the port's stream near its completion front is the flag, the lines before
            // it are its data
            automatic int k = n - 1 - (agent_rng.next() % ((n - 4) < flag_reach ? (n - 4) : flag_reach));
            agent_op(a, stream[p][k], OP_LOAD);
            for (int d = 1; d <= 3; d++) agent_op(a, stream[p][k-d], OP_LOAD);
            if (agent_rng.chance(50)) for (int d = 0; d <= 3; d++) agent_op(a, stream[p][k-d], OP_EVICT);
          end
        end
      end
    end
  end

endmodule
