module tb_snp;
  import bhm_pkg::*;

  localparam int SLICE = 2;
  localparam int LATE_GAP = 48;
  localparam int MAX_LATE = 40;
  localparam int DECLARE_BOUND = 256;
  // a quarantine may end 16 cycles after the response bound, and the tracker takes one of them
  localparam int END_LATE = 15;
  localparam int IN_TIME_MARGIN = 2;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic        req_valid;
  logic        req_ready;
  snp_req_t    req;
  logic        osnp_valid;
  logic        osnp_ready;
  osnp_t       osnp;
  logic        cresp_valid;
  cresp_t      cresp;
  logic        sdata_valid;
  sdata_t      sdata;
  logic        rsp_valid;
  logic        issued_valid;
  trk_idx_t    issued_trk;
  int          issued_at[$];
  trk_idx_t    issued_q[$];
  snp_rsp_t    rsp;
  logic        qend_valid;
  trk_idx_t    qend_trk;
  logic        qend_late;
  logic        err_valid;
  logic        err_ready;
  err_evt_t    err;
  logic [2:0]  perf_snoop;
  logic [2:0]  perf_cresp;
  logic        perf_timeout;
  logic        idle;
  logic        osnp_spec;
  logic        spec_room;

  bhm_snp #(
    .SLICE(SLICE)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_req_valid   (req_valid),
    .o_req_ready   (req_ready),
    .i_req         (req),
    .o_osnp_valid  (osnp_valid),
    .i_osnp_ready  (osnp_ready),
    .o_osnp        (osnp),
    .o_osnp_spec   (osnp_spec),
    .i_spec_room   (spec_room),
    .i_cresp_valid (cresp_valid),
    .i_cresp       (cresp),
    .i_sdata_valid (sdata_valid),
    .i_sdata       (sdata),
    .o_rsp_valid   (rsp_valid),
    .o_rsp         (rsp),
    .o_issued_valid(issued_valid),
    .o_issued_trk  (issued_trk),
    .o_qend_valid  (qend_valid),
    .o_qend_trk    (qend_trk),
    .o_qend_late   (qend_late),
    .o_err_valid   (err_valid),
    .i_err_ready   (err_ready),
    .o_err         (err),
    .o_perf_snoop  (perf_snoop),
    .o_perf_cresp  (perf_cresp),
    .o_perf_timeout(perf_timeout),
    .o_idle        (idle)
  );

  // test knobs
  int          num_snoops;
  int          tmo_fixed;
  int          pool_size;
  int          req_pct;
  int          osnp_ready_pct;
  int          err_ready_pct;
  int          fault_pct;
  int          stray_pct;
  int          max_delay;
  int          late_span;
  int          edge_pct;
  int          err_period;
  int          err_every;
  int          tmo_pending;
  int          reset_at;
  int          reset_len;
  bit          late_check;

  // stimulus bookkeeping
  typedef struct {
    snp_type_e  kind;
    line_addr_t addr;
    timeout_t   timeout;
    trk_idx_t   trk;
    logic [7:0] gen;
    logic       spec;
  } issued_t;

  typedef struct {
    snp_res_e   kind;
    line_data_t data;
    line_mask_t poison;
    int         lo;
    int         hi;
    int         hs_at;
  } expect_t;

  typedef struct {
    cresp_e     resp;
    logic [1:0] code;
    snp_tag_t   tag;
  } cev_t;

  typedef struct {
    snp_tag_t   tag;
    line_data_t data;
    line_mask_t poison;
  } dev_t;

  // reference state of each tracker
  bit          busy     [NUM_TRK];
  bit          live     [NUM_TRK];
  bit          timed_out[NUM_TRK];
  bit          rsp_seen [NUM_TRK];
  bit          rsp_mod  [NUM_TRK];
  bit          data_seen[NUM_TRK];
  bit          ended    [NUM_TRK];
  int          end_from [NUM_TRK];
  int          hs_cycle [NUM_TRK];
  int          tmo_of   [NUM_TRK];
  snp_type_e   kind_of  [NUM_TRK];
  line_addr_t  addr_of  [NUM_TRK];
  logic [7:0]  gen_of   [NUM_TRK];
  line_data_t  data_of  [NUM_TRK];
  line_mask_t  poison_of[NUM_TRK];
  expect_t     exp_q    [NUM_TRK][$];
  int          pool     [$];

  issued_t     accepted_q[$];
  cev_t        cresp_at  [int];
  dev_t        sdata_at  [int];

  int          cyc;
  int          issued;
  int          finished;
  int          exp_stray;
  int          exp_illegal;
  int          got_stray;
  int          last_input;
  int          got_illegal;
  int          exp_tmo_addr[line_addr_t];
  int          exp_cinv_addr[line_addr_t];
  int          got_tmo_addr[line_addr_t];
  int          got_cinv_addr[line_addr_t];
  int          exp_perf_snoop[3];
  int          exp_perf_cresp[3];
  int          exp_perf_timeout;
  int          got_perf_snoop[3];
  int          got_perf_cresp[3];
  int          got_perf_timeout;
  int          worst_late;
  int          min_backlog;
  int          peak_backlog;
  int          worst_end;
  int          ends_before_timeout;
  int          ends_before_late;
  int          results;
  int          pending;
  int          handshakes;
  int          declare_due[$];
  int          declare_late;
  int          due_before;
  bit          hold_req;
  bit          stop_faults;

  // internal events counted for the summary line only
  int owed_pushes;
  int owed_late;
  always @(posedge clk) begin
    if (rst_n && dut.t_owed_push) owed_pushes++;
    if (rst_n && dut.t_late_push) owed_late++;
  end

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, why);
  endfunction

  function automatic int urand(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int pct);
    return urand(100) < pct;
  endfunction

  function automatic line_data_t rand_data();
    line_data_t d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic line_mask_t rand_poison();
    line_mask_t p;
    p = '0;
    if (chance(30)) p = {$urandom, $urandom};
    return p;
  endfunction

  // first free slot in [lo, hi], from pref upward then from lo
  function automatic int cresp_slot(int lo, int hi, int pref);
    for (int c = pref; c <= hi; c++) if (!cresp_at.exists(c)) return c;
    for (int c = lo; c < pref; c++) if (!cresp_at.exists(c)) return c;
    return -1;
  endfunction

  function automatic int sdata_slot(int lo, int hi, int pref);
    for (int c = pref; c <= hi; c++) if (!sdata_at.exists(c)) return c;
    for (int c = lo; c < pref; c++) if (!sdata_at.exists(c)) return c;
    return -1;
  endfunction

  function automatic void put_cresp(int c, cresp_e resp, snp_tag_t tag);
    cresp_at[c] = '{resp: resp, code: 2'(resp), tag: tag};
  endfunction

  function automatic void put_sdata(int c, snp_tag_t tag, line_data_t data, line_mask_t poison);
    sdata_at[c] = '{tag: tag, data: data, poison: poison};
  endfunction

  // behavioural fabric: plan the answer to a snoop handshaken at cycle h
  function automatic void plan_answer(trk_idx_t trk, int h);
    snp_tag_t   tag;
    int         tmo;
    int         category;
    int         comp_lo;
    int         comp_hi;
    int         comp;
    int         part;
    int         c_at;
    int         d_at;
    cresp_e     resp;
    line_data_t data;
    line_mask_t poison;
    bit         fault;

    tag   = '{gen: gen_of[trk], trk: trk};
    tmo   = tmo_of[trk];
    fault = chance(fault_pct);

    // 0 in time, 1 late, 2 no answer
    category = 0;
    if (fault) category = urand(3);
    if (category == 0) begin
      comp_lo = h + 1;
      comp_hi = h + tmo - IN_TIME_MARGIN;
      comp = h + 1 + urand((chance(80) ? max_delay : tmo - IN_TIME_MARGIN));
      if (comp > comp_hi) comp = comp_hi;
    end else begin
      comp_lo = h + tmo + LATE_GAP;
      comp_hi = h + RESP_BOUND;
      comp = comp_lo + urand(comp_hi - comp_lo + 1);
      if (comp > comp_lo + late_span) comp = comp_lo + urand(late_span + 1);
      // the last cycle the response bound allows
      if (chance(edge_pct)) comp = comp_hi;
    end

    case (urand(
      10
    ))
      0, 1, 2, 3: resp = CRESP_MISS;
      4, 5: resp = (kind_of[trk] == SNP_SR || fault) ? CRESP_CLEAN : CRESP_MISS;
      default: resp = CRESP_MODIFIED;
    endcase
    data   = rand_data();
    poison = rand_poison();
    c_at   = -1;
    d_at   = -1;

    if (category != 2) begin
      if (resp != CRESP_MODIFIED) begin
        c_at = cresp_slot(comp_lo, comp_hi, comp);
        if (c_at >= 0) put_cresp(c_at, resp, tag);
        // data without modified
        if (fault && chance(25)) begin
          d_at = sdata_slot(h + 1, h + RESP_BOUND, h + 1 + urand(RESP_BOUND));
          if (d_at >= 0) put_sdata(d_at, tag, rand_data(), rand_poison());
        end
      end else begin
        // the later of response and data completes the answer
        part = comp - urand(8);
        if (part <= h) part = h + 1;
        case (urand(
          3
        ))
          0: begin
            c_at = cresp_slot(comp_lo, comp_hi, comp);
            if (c_at >= 0) begin
              d_at = sdata_slot(h + 1, c_at, (part < c_at) ? part : c_at);
              if (d_at >= 0) put_sdata(d_at, tag, data, poison);
              put_cresp(c_at, resp, tag);
            end
          end
          1: begin
            d_at = sdata_slot(comp_lo, comp_hi, comp);
            if (d_at >= 0) begin
              c_at = cresp_slot(h + 1, d_at, (part < d_at) ? part : d_at);
              if (c_at >= 0) put_cresp(c_at, resp, tag);
              put_sdata(d_at, tag, data, poison);
            end
          end
          default: begin
            c_at = -1;
            for (int c = comp; c <= comp_hi; c++) begin
              if (!cresp_at.exists(c) && !sdata_at.exists(c)) begin
                c_at = c;
                break;
              end
            end
            if (c_at >= 0) begin
              d_at = c_at;
              put_cresp(c_at, resp, tag);
              put_sdata(d_at, tag, data, poison);
            end
          end
        endcase
      end
    end

    // duplicates, later than the original and inside the response bound
    if (fault && c_at >= 0 && c_at < h + RESP_BOUND && chance(40)) begin
      int dup;
      dup = cresp_slot(c_at + 1, h + RESP_BOUND, c_at + 1 + urand(h + RESP_BOUND - c_at));
      if (dup >= 0) put_cresp(dup, cresp_e'(urand(3)), tag);
    end
    if (fault && d_at >= 0 && d_at < h + RESP_BOUND && chance(40)) begin
      int dup;
      dup = sdata_slot(d_at + 1, h + RESP_BOUND, d_at + 1 + urand(h + RESP_BOUND - d_at));
      if (dup >= 0) put_sdata(dup, tag, rand_data(), rand_poison());
    end
  endfunction

  function automatic void expect_result(trk_idx_t trk, snp_res_e kind, int lo, int hi);
    exp_q[trk].push_back('{kind: kind, data: data_of[trk], poison: poison_of[trk], lo: lo,
                         hi: hi, hs_at: handshakes});
    pending++;
  endfunction

  function automatic bit tag_live(snp_tag_t tag);
    return (32'(tag.trk) < NUM_TRK) && live[tag.trk] && (gen_of[tag.trk] == tag.gen);
  endfunction

  // reference decode of one combined response, from the contract
  function automatic void ref_cresp(cev_t ev);
    trk_idx_t t;
    t = ev.tag.trk;
    if (ev.code == 2'd3) begin
      exp_illegal++;
      return;
    end
    if (!tag_live(ev.tag) || rsp_seen[t]) begin
      exp_stray++;
      return;
    end
    rsp_seen[t] = 1'b1;
    rsp_mod[t]  = (ev.resp == CRESP_MODIFIED);
    exp_perf_cresp[ev.code]++;
    if (ev.resp != CRESP_MODIFIED) begin
      if (data_seen[t]) exp_stray++;
      if (!timed_out[t]) begin
        expect_result(t, (ev.resp == CRESP_CLEAN) ? SRES_CLEAN : SRES_MISS, cyc + 1, cyc + 1000000);
        if (ev.resp == CRESP_CLEAN && kind_of[t] != SNP_SR) exp_cinv_addr[addr_of[t]]++;
        live[t] = 1'b0;
      end
    end else if (data_seen[t]) begin
      expect_result(t, timed_out[t] ? SRES_LATE_MOD : SRES_MODIFIED, cyc + 1, cyc + 1000000);
      if (!timed_out[t]) live[t] = 1'b0;
    end
  endfunction

  function automatic void ref_sdata(dev_t ev);
    trk_idx_t t;
    t = ev.tag.trk;
    if (!tag_live(ev.tag) || data_seen[t] || (rsp_seen[t] && !rsp_mod[t])) begin
      exp_stray++;
      return;
    end
    data_seen[t] = 1'b1;
    data_of[t]   = ev.data;
    poison_of[t] = ev.poison;
    if (rsp_seen[t]) begin
      expect_result(t, timed_out[t] ? SRES_LATE_MOD : SRES_MODIFIED, cyc + 1, cyc + 1000000);
      if (!timed_out[t]) live[t] = 1'b0;
    end
  endfunction

  function automatic void ref_timers();
    int hi;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!live[t]) continue;
      if (!timed_out[t] && cyc - hs_cycle[t] == tmo_of[t]) begin
        timed_out[t] = 1'b1;
        declare_due.push_back(cyc);
        if ($test$plusargs("trace"))
          $display(
            "%0d timeout trk %0d hs %0d rsp %0d data %0d",
            cyc,
            t,
            hs_cycle[t],
            rsp_seen[t],
            data_seen[t]
          );
        exp_tmo_addr[addr_of[t]]++;
        exp_perf_timeout++;
        // with the error channel taking one event every err_every cycles, a TIMEOUT waits for two
        // events to leave the four-entry queue, and for one more per TIMEOUT ahead of it
        if (!late_check) hi = cyc + 1000000;
        else if (err_every != 0) hi = cyc + MAX_LATE + err_every * (2 + tmo_pending);
        else hi = cyc + MAX_LATE + pending;
        expect_result(t, SRES_TIMEOUT, cyc, hi);
        tmo_pending++;
      end
      if (timed_out[t] && cyc - hs_cycle[t] == RESP_BOUND) begin
        if (data_seen[t] && !rsp_seen[t]) exp_stray++;
        live[t] = 1'b0;
        end_from[t] = cyc;
      end
    end
  endfunction

  // a tracker is done with its snoop after its last result and, after a timeout, its quarantine end
  function automatic void retire(trk_idx_t t);
    busy[t]  = 1'b0;
    ended[t] = 1'b0;
    pool.push_back(int'(t));
    finished++;
  endfunction

  // quarantine end, at most END_LATE cycles after the response bound. it may pass the tracker's
  // own TIMEOUT and LATE_MOD results, and says whether a LATE_MOD is still to come
  function automatic void check_end();
    trk_idx_t t;
    bit       late_due;
    t = qend_trk;
    if ($test$plusargs("trace")) $display("%0d quarantine end trk %0d late %0d", cyc, t, qend_late);
    if (32'(t) >= NUM_TRK || end_from[t] < 0)
      fail($sformatf("quarantine end for tracker %0d, which has none due", t));
    if (cyc - end_from[t] > worst_end) worst_end = cyc - end_from[t];
    if (cyc - end_from[t] > END_LATE)
      fail($sformatf("tracker %0d quarantine ended %0d cycles after the response bound", t,
                     cyc - end_from[t]));
    late_due = 1'b0;
    foreach (exp_q[t][k]) begin
      if (exp_q[t][k].kind == SRES_LATE_MOD) late_due = 1'b1;
      if (exp_q[t][k].kind == SRES_TIMEOUT) ends_before_timeout++;
    end
    if (late_due) ends_before_late++;
    if (qend_late != late_due)
      fail($sformatf("tracker %0d quarantine end late flag %0d, expected %0d", t, qend_late,
                     late_due));
    end_from[t] = -1;
    ended[t] = 1'b1;
    if (exp_q[t].size() == 0) retire(t);
  endfunction

  function automatic void check_result();
    expect_t e;
    if ($test$plusargs("trace")) $display("%0d result trk %0d %s", cyc, rsp.trk, rsp.kind.name());
    if (exp_q[rsp.trk].size() == 0)
      fail($sformatf("unexpected result %s for tracker %0d", rsp.kind.name(), rsp.trk));
    e = exp_q[rsp.trk].pop_front();
    pending--;
    if (e.kind == SRES_TIMEOUT) tmo_pending--;
    if (e.kind != rsp.kind)
      fail($sformatf("tracker %0d result %s, expected %s", rsp.trk, rsp.kind.name(), e.kind.name()
           ));
    if (cyc < e.lo || cyc > e.hi)
      fail(
        $sformatf(
        "tracker %0d result %s at %0d outside [%0d, %0d]", rsp.trk, rsp.kind.name(), cyc, e.lo, e.hi
        ));
    if (e.kind == SRES_TIMEOUT) begin
      if (cyc - e.lo > worst_late) worst_late = cyc - e.lo;
    end
    if ((e.kind == SRES_MODIFIED || e.kind == SRES_LATE_MOD) && (rsp.data != e.data || rsp.poison != e.poison))
      fail($sformatf("tracker %0d %s data or poison mismatch", rsp.trk, rsp.kind.name()));
    results++;
    if (e.kind == SRES_MISS || e.kind == SRES_CLEAN || e.kind == SRES_MODIFIED) begin
      if (exp_q[rsp.trk].size() != 0) fail("results left after the last one of a snoop");
      retire(rsp.trk);
    end else if (ended[rsp.trk] && exp_q[rsp.trk].size() == 0) begin
      retire(rsp.trk);
    end
  endfunction

  function automatic void check_issued();
    if (issued_q.size() == 0) fail($sformatf("unexpected issue report for tracker %0d", issued_trk));
    if (issued_trk != issued_q[0] || cyc != issued_at[0])
      fail($sformatf("issue report for tracker %0d at %0d, expected tracker %0d at %0d", issued_trk,
                     cyc, issued_q[0], issued_at[0]));
    void'(issued_q.pop_front());
    void'(issued_at.pop_front());
  endfunction

  function automatic void check_err();
    if (err.src != ESRC_SLICE || err.unit != 2'(SLICE) || err.fatal || err.id != '0)
      fail("error record source fields wrong");
    case (err.code)
      ERR_STRAY: begin
        got_stray++;
        if (err.addr != '0) fail("stray record with an address");
      end
      ERR_ILLEGAL: got_illegal++;
      ERR_TIMEOUT: begin
        if (err.addr[LINE_OFFSET_W-1:0] != '0) fail("timeout record not line aligned");
        got_tmo_addr[err.addr[ADDR_W-1:LINE_OFFSET_W]]++;
      end
      ERR_CLEAN_INV: got_cinv_addr[err.addr[ADDR_W-1:LINE_OFFSET_W]]++;
      default: fail($sformatf("unexpected error code %s", err.code.name()));
    endcase
  endfunction

  // faults not tied to a snoop: stray tags and illegal codes
  function automatic void inject_strays(int c);
    snp_tag_t tag;
    int t;
    if (stop_faults || !chance(stray_pct)) return;
    t = urand(256);
    tag.trk = trk_idx_t'(t);
    tag.gen = $urandom;
    if (t < NUM_TRK) tag.gen = gen_of[t] - 8'(1 + urand(4));
    case (urand(
      3
    ))
      0: if (!cresp_at.exists(c)) put_cresp(c, cresp_e'(urand(3)), tag);
      1: if (!sdata_at.exists(c)) put_sdata(c, tag, rand_data(), rand_poison());
      default: if (!cresp_at.exists(c)) cresp_at[c] = '{resp: CRESP_MISS, code: 2'd3, tag: tag};
    endcase
  endfunction

  // everything outstanding is abandoned by a reset, and records in flight are lost
  function automatic void clear_model();
    int order[NUM_TRK];
    issued_q.delete();
    issued_at.delete();
    for (int t = 0; t < NUM_TRK; t++) begin
      busy[t]      = 1'b0;
      ended[t]     = 1'b0;
      end_from[t]  = -1;
      live[t]      = 1'b0;
      timed_out[t] = 1'b0;
      rsp_seen[t]  = 1'b0;
      rsp_mod[t]   = 1'b0;
      data_seen[t] = 1'b0;
      gen_of[t]    = '0;
      exp_q[t].delete();
    end
    pool.delete();
    for (int i = 0; i < NUM_TRK; i++) order[i] = i;
    // a packed pool puts the trackers side by side, so several expire in one scan group
    if (!$test$plusargs("packed_pool")) order.shuffle();
    for (int i = 0; i < pool_size && i < NUM_TRK; i++) pool.push_back(order[i]);
    accepted_q.delete();
    cresp_at.delete();
    sdata_at.delete();
    pending     = 0;
    tmo_pending = 0;
    finished    = issued;
    hold_req    = 1'b0;
    exp_stray   = 0;
    got_stray   = 0;
    last_input  = 0;
    exp_illegal = 0;
    got_illegal = 0;
    exp_tmo_addr.delete();
    got_tmo_addr.delete();
    exp_cinv_addr.delete();
    got_cinv_addr.delete();
    for (int k = 0; k < 3; k++) begin
      exp_perf_snoop[k] = 0;
      got_perf_snoop[k] = 0;
      exp_perf_cresp[k] = 0;
      got_perf_cresp[k] = 0;
    end
    exp_perf_timeout = 0;
    got_perf_timeout = 0;
    declare_due.delete();
    declare_late = 0;
  endfunction

  initial begin
    if (!$value$plusargs("snoops=%d", num_snoops)) num_snoops = 3000;
    if (!$value$plusargs("tmo=%d", tmo_fixed)) tmo_fixed = 512;
    if (!$value$plusargs("pool=%d", pool_size)) pool_size = NUM_TRK;
    if (!$value$plusargs("req_pct=%d", req_pct)) req_pct = 60;
    if (!$value$plusargs("osnp_ready_pct=%d", osnp_ready_pct)) osnp_ready_pct = 70;
    if (!$value$plusargs("err_ready_pct=%d", err_ready_pct)) err_ready_pct = 100;
    if (!$value$plusargs("fault_pct=%d", fault_pct)) fault_pct = 0;
    if (!$value$plusargs("stray_pct=%d", stray_pct)) stray_pct = 0;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 40;
    if (!$value$plusargs("late_span=%d", late_span)) late_span = RESP_BOUND;
    if (!$value$plusargs("edge_pct=%d", edge_pct)) edge_pct = 0;
    if (!$value$plusargs("err_period=%d", err_period)) err_period = 0;
    if (!$value$plusargs("err_every=%d", err_every)) err_every = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 2;
    late_check = !$test$plusargs("no_late_check");
    if (!$value$plusargs("min_backlog=%d", min_backlog)) min_backlog = 0;
    peak_backlog = 0;


    clear_model();

    req_valid   = 1'b0;
    req         = '0;
    spec_room   = 1'b1;
    osnp_ready  = 1'b0;
    cresp_valid = 1'b0;
    cresp       = '0;
    sdata_valid = 1'b0;
    sdata       = '0;
    err_ready   = 1'b0;
    cyc         = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      @(posedge clk);
      cyc++;
      if (cyc > WATCHDOG) begin
        $display("issued %0d finished %0d pending %0d strays %0d/%0d idle %0d", issued, finished,
                 pending, got_stray, exp_stray, idle);
        fail("watchdog: test did not finish");
      end

      // reset in mid-traffic: every valid and ready output stays low while it is seen
      if (reset_at != 0 && cyc == reset_at) rst_n <= 1'b0;
      if (reset_at != 0 && cyc > reset_at && cyc <= reset_at + reset_len + 1) begin
        if (cyc == reset_at + 1) clear_model();
        if (cyc >= reset_at + 2 && (req_ready || osnp_valid || rsp_valid || qend_valid || issued_valid ||
                                    err_valid))
          fail("output valid or ready during reset");
        if (cyc == reset_at + reset_len) rst_n <= 1'b1;
        req_valid   <= 1'b0;
        cresp_valid <= 1'b0;
        sdata_valid <= 1'b0;
        osnp_ready  <= chance(50);
        err_ready   <= chance(50);
        continue;
      end

      // deepest stray backlog, read from the unit for the report and the flood tests
      if (int'(dut.u_out.stray_pend_r) > peak_backlog) peak_backlog = int'(dut.u_out.stray_pend_r);

      // requests and snoop issue
      if (req_valid && req_ready) begin
        issued_t a;
        a.kind    = req.kind;
        a.addr    = req.addr;
        a.timeout = req.timeout;
        a.trk     = req.trk;
        a.spec    = req.spec;
        a.gen     = gen_of[req.trk] + 1'b1;
        gen_of[req.trk] = a.gen;
        accepted_q.push_back(a);
        hold_req = 1'b0;
        issued++;
      end
      if (osnp_valid && osnp_ready) begin
        issued_t a;
        trk_idx_t t;
        if (accepted_q.size() == 0) fail("osnp without a request");
        a = accepted_q.pop_front();
        if (osnp.kind != a.kind || osnp.addr != a.addr || osnp.tag.trk != a.trk || osnp.tag.gen != a.gen
            || osnp_spec != a.spec)
          fail("osnp does not match the oldest request");
        t = a.trk;
        handshakes++;
        if ($test$plusargs("trace")) $display("%0d osnp trk %0d", cyc, t);
        live[t]      = 1'b1;
        timed_out[t] = 1'b0;
        rsp_seen[t]  = 1'b0;
        rsp_mod[t]   = 1'b0;
        data_seen[t] = 1'b0;
        hs_cycle[t]  = cyc;
        tmo_of[t]    = int'(a.timeout);
        kind_of[t]   = a.kind;
        addr_of[t]   = a.addr;
        exp_perf_snoop[a.kind]++;
        issued_q.push_back(t);
        issued_at.push_back(cyc + 1);
        plan_answer(t, cyc);
      end

      // fabric inputs seen at this edge
      if (cresp_valid) ref_cresp(cresp_at[cyc]);
      if (sdata_valid) ref_sdata(sdata_at[cyc]);
      if (cresp_at.exists(cyc)) cresp_at.delete(cyc);
      if (sdata_at.exists(cyc)) sdata_at.delete(cyc);
      due_before = declare_due.size();
      ref_timers();

      // outputs. an end is checked ahead of a result of the same cycle, which it may pass
      if (qend_valid) check_end();
      if (rsp_valid) check_result();
      if (issued_valid) check_issued();
      if (issued_at.size() != 0 && issued_at[0] < cyc) fail("issue report missing");
      if (err_valid && err_ready) check_err();
      for (int k = 0; k < 3; k++) begin
        got_perf_snoop[k] += int'(perf_snoop[k]);
        got_perf_cresp[k] += int'(perf_cresp[k]);
      end
      got_perf_timeout += int'(perf_timeout);

      // every timeout is declared within its window after T cycles
      if (got_perf_timeout > due_before) fail("timeout declared before its snoop timed out");
      while (declare_late < declare_due.size() && declare_due[declare_late] + DECLARE_BOUND <= cyc)
      declare_late++;
      if (got_perf_timeout < declare_late) fail("timeout not declared within its window");

      // end of test
      if (issued >= num_snoops) stop_faults = 1'b1;
      // a response is in the model from the cycle it is driven, and reaches the idle status of the
      // unit three cycles later
      if (cresp_valid || sdata_valid) last_input = cyc;
      if (issued >= num_snoops && finished == issued && cresp_at.size() == 0 && sdata_at.size() == 0
          && cyc > last_input + 3 && idle && !err_valid) begin
        break;
      end

      // next request
      if (!hold_req && issued < num_snoops && pool.size() != 0 && chance(req_pct)) begin
        int pick;
        trk_idx_t t;
        pick = urand(pool.size());
        t = trk_idx_t'(pool[pick]);
        pool.delete(pick);
        busy[t] = 1'b1;
        req.trk <= t;
        req.kind <= snp_type_e'(urand(3));
        req.addr <= {$urandom, $urandom};
        req.timeout <= timeout_t'((tmo_fixed != 0) ? tmo_fixed : TIMEOUT_MIN + urand(TIMEOUT_MAX - TIMEOUT_MIN + 1));
        req.spec <= chance(50);
        hold_req = 1'b1;
      end
      req_valid <= hold_req;

      inject_strays(cyc + 1);
      cresp_valid <= cresp_at.exists(cyc + 1);
      if (cresp_at.exists(cyc + 1)) begin
        cresp.resp <= cresp_e'(cresp_at[cyc+1].code);
        cresp.tag  <= cresp_at[cyc+1].tag;
      end
      sdata_valid <= sdata_at.exists(cyc + 1);
      if (sdata_at.exists(cyc + 1))
        sdata <= '{
          tag: sdata_at[cyc+1].tag,
          data: sdata_at[cyc+1].data,
          poison: sdata_at[cyc+1].poison
        };
      osnp_ready <= chance(osnp_ready_pct);
      spec_room  <= chance(90);
      // error channel: random, or stalled for three quarters of each period
      if (stop_faults && finished == issued) err_ready <= 1'b1;
      else if (err_period != 0) err_ready <= (cyc % err_period) >= (err_period * 3 / 4);
      else if (err_every != 0) err_ready <= (cyc % err_every) == 0;
      else err_ready <= chance(err_ready_pct);
    end

    // final accounting
    if (got_stray != exp_stray)
      fail($sformatf("stray records %0d, expected %0d", got_stray, exp_stray));
    if (got_illegal != exp_illegal)
      fail($sformatf("illegal records %0d, expected %0d", got_illegal, exp_illegal));
    if (got_tmo_addr != exp_tmo_addr) fail("timeout records differ from the expected lines");
    if (got_cinv_addr != exp_cinv_addr)
      fail("clean-on-invalidate records differ from the expected lines");
    for (int k = 0; k < 3; k++) begin
      if (got_perf_snoop[k] != exp_perf_snoop[k]) fail($sformatf("snoop count %0d wrong", k));
      if (got_perf_cresp[k] != exp_perf_cresp[k]) fail($sformatf("response count %0d wrong", k));
    end
    if (got_perf_timeout != exp_perf_timeout) fail("timeout count wrong");
    for (int t = 0; t < NUM_TRK; t++) begin
      if (exp_q[t].size() != 0) fail($sformatf("tracker %0d results missing", t));
      if (end_from[t] >= 0) fail($sformatf("tracker %0d quarantine end missing", t));
    end
    $display(
      "snoops %0d results %0d timeouts %0d (%0d owed, %0d with late data) strays %0d illegal %0d worst timer lateness %0d",
      issued, results, exp_perf_timeout, owed_pushes, owed_late, exp_stray, exp_illegal,
      worst_late);
    $display("worst quarantine end %0d cycles after the response bound, %0d ends ahead of their TIMEOUT, %0d ahead of their LATE_MOD",
             worst_end, ends_before_timeout, ends_before_late);
    if (peak_backlog < min_backlog)
      fail($sformatf("stray backlog peaked at %0d, below the %0d the test needs", peak_backlog,
                     min_backlog));
    $display("deepest stray backlog %0d", peak_backlog);
    $display("%0d cycles, %0d handshakes: %0d snoops per 100 cycles", cyc, handshakes,
             handshakes * 100 / cyc);
    $display("TEST PASSED");
    $finish;
  end

endmodule
