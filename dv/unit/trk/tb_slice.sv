module tb_slice;
  import bhm_pkg::*;

  parameter int RD_TRK = 16;
  parameter int WR_TRK = 8;
  localparam int SLICE = 1;
  localparam int WATCHDOG = 300000;
  // an answer queued behind the write-back goes out at most this many cycles after its data handshake
  localparam int ANS_AFTER_WHS = 18;
  localparam int SEQ_MOD = 1 << SEQ_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic        [NUM_PORTS-1:0] wq_valid;
  wline_t      [NUM_PORTS-1:0] wq;
  logic        [NUM_PORTS-1:0] wq_pop;
  logic        [NUM_PORTS-1:0] rq_valid;
  rline_t      [NUM_PORTS-1:0] rq;
  logic        [NUM_PORTS-1:0] rq_pop;
  logic                        wcpl_valid;
  logic                        wcpl_ready;
  wcpl_t                       wcpl;
  logic                        place_valid;
  logic                        place_ready;
  place_t                      place;
  logic                        pull_valid;
  logic                        pull_ready;
  pull_t                       pull;
  logic                        pdata_valid;
  logic                        pdata_ready;
  pdata_t                      pdata;
  logic                        evt_valid;
  own_evt_t                    evt;
  logic                        rel_valid;
  rel_req_t                    rel;
  logic        [NUM_PORTS-1:0] rel_rsp_valid;
  rel_rsp_t    [NUM_PORTS-1:0] rel_rsp;
  logic        [NUM_PORTS-1:0] commit_valid;
  commit_t     [NUM_PORTS-1:0] commit;
  seq_t        [NUM_PORTS-1:0] heads;
  logic                        osnp_valid;
  logic                        osnp_ready;
  osnp_t                       osnp;
  logic                        cresp_valid;
  cresp_t                      cresp;
  logic                        sdata_valid;
  sdata_t                      sdata;
  logic                        isnp_valid;
  logic                        isnp_ready;
  isnp_t                       isnp;
  logic                        iresp_valid;
  iresp_t                      iresp;
  logic                        m_awvalid;
  logic                        m_awready;
  logic        [MEM_ID_W-1:0]  m_awid;
  logic        [ADDR_W-1:0]    m_awaddr;
  logic        [AXI_LEN_W-1:0] m_awlen;
  logic        [AXI_SIZE_W-1:0] m_awsize;
  logic        [1:0]           m_awburst;
  logic                        m_wvalid;
  logic                        m_wready;
  logic        [DATA_W-1:0]    m_wdata;
  logic        [STRB_W-1:0]    m_wstrb;
  logic                        m_wlast;
  logic        [STRB_W-1:0]    m_wuser;
  logic                        m_bvalid;
  logic                        m_bready;
  logic        [MEM_ID_W-1:0]  m_bid;
  logic        [1:0]           m_bresp;
  logic                        m_arvalid;
  logic                        m_arready;
  logic        [MEM_ID_W-1:0]  m_arid;
  logic        [ADDR_W-1:0]    m_araddr;
  logic        [AXI_LEN_W-1:0] m_arlen;
  logic        [AXI_SIZE_W-1:0] m_arsize;
  logic        [1:0]           m_arburst;
  logic                        m_rvalid;
  logic                        m_rready;
  logic        [MEM_ID_W-1:0]  m_rid;
  logic        [DATA_W-1:0]    m_rdata;
  logic        [1:0]           m_rresp;
  logic                        m_rlast;
  logic        [STRB_W-1:0]    m_ruser;
  logic                        err_valid;
  logic                        err_ready;
  err_evt_t                    err;
  slice_perf_t                 perf;
  logic                        idle;

  bhm_slice #(
    .SLICE (SLICE),
    .RD_TRK(RD_TRK),
    .WR_TRK(WR_TRK)
  ) dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_wq_valid     (wq_valid),
    .i_wq           (wq),
    .o_wq_pop       (wq_pop),
    .i_rq_valid     (rq_valid),
    .i_rq           (rq),
    .o_rq_pop       (rq_pop),
    .o_wcpl_valid   (wcpl_valid),
    .i_wcpl_ready   (wcpl_ready),
    .o_wcpl         (wcpl),
    .o_place_valid  (place_valid),
    .i_place_ready  (place_ready),
    .o_place        (place),
    .i_pull_valid   (pull_valid),
    .o_pull_ready   (pull_ready),
    .i_pull         (pull),
    .o_pdata_valid  (pdata_valid),
    .i_pdata_ready  (pdata_ready),
    .o_pdata        (pdata),
    .o_evt_valid    (evt_valid),
    .o_evt          (evt),
    .o_rel_valid    (rel_valid),
    .o_rel          (rel),
    .i_rel_rsp_valid(rel_rsp_valid),
    .i_rel_rsp      (rel_rsp),
    .i_commit_valid (commit_valid),
    .i_commit       (commit),
    .i_heads        (heads),
    .o_osnp_valid   (osnp_valid),
    .i_osnp_ready   (osnp_ready),
    .o_osnp         (osnp),
    .i_cresp_valid  (cresp_valid),
    .i_cresp        (cresp),
    .i_sdata_valid  (sdata_valid),
    .i_sdata        (sdata),
    .i_isnp_valid   (isnp_valid),
    .o_isnp_ready   (isnp_ready),
    .i_isnp         (isnp),
    .o_iresp_valid  (iresp_valid),
    .o_iresp        (iresp),
    .o_m_awvalid    (m_awvalid),
    .i_m_awready    (m_awready),
    .o_m_awid       (m_awid),
    .o_m_awaddr     (m_awaddr),
    .o_m_awlen      (m_awlen),
    .o_m_awsize     (m_awsize),
    .o_m_awburst    (m_awburst),
    .o_m_wvalid     (m_wvalid),
    .i_m_wready     (m_wready),
    .o_m_wdata      (m_wdata),
    .o_m_wstrb      (m_wstrb),
    .o_m_wlast      (m_wlast),
    .o_m_wuser      (m_wuser),
    .i_m_bvalid     (m_bvalid),
    .o_m_bready     (m_bready),
    .i_m_bid        (m_bid),
    .i_m_bresp      (m_bresp),
    .o_m_arvalid    (m_arvalid),
    .i_m_arready    (m_arready),
    .o_m_arid       (m_arid),
    .o_m_araddr     (m_araddr),
    .o_m_arlen      (m_arlen),
    .o_m_arsize     (m_arsize),
    .o_m_arburst    (m_arburst),
    .i_m_rvalid     (m_rvalid),
    .o_m_rready     (m_rready),
    .i_m_rid        (m_rid),
    .i_m_rdata      (m_rdata),
    .i_m_rresp      (m_rresp),
    .i_m_rlast      (m_rlast),
    .i_m_ruser      (m_ruser),
    .o_err_valid    (err_valid),
    .i_err_ready    (err_ready),
    .o_err          (err),
    .o_perf         (perf),
    .o_idle         (idle)
  );

  int cyc = 0;
  string test;

  function automatic void fail(string why);
    $display("TEST FAILED: %s (cycle %0d, test %s)", why, cyc, test);
    $fatal(1, why);
  endfunction

  // knobs
  int osnp_ready_pct = 100;
  int snp_lat_min = 8;
  int snp_lat_max = 30;
  int mem_rlat = 40;
  // memory read latency drawn from mem_rlat to mem_rlat_max, with R beats of other IDs reordered
  int mem_rlat_max = 0;
  int mem_w_pct = 100;
  int mem_ar_pct = 100;
  int wcpl_ready_pct = 100;
  // the home node keeps every write response back while set
  bit b_hold = 1'b0;
  int isnp_lim = 64;
  int spec = 1;
  bit trace = 0;
  int clean_pct = 0;
  int late_pct = 0;
  int late_min = 40;
  bit late_seen = 1'b0;
  int req_tmo = TIMEOUT_MAX;
  int rerr_pct = 0;
  int wpoison_pct = 0;
  bit rd_fatal = 1'b0;
  bit rerr_seen[256];
  int err_count[err_code_e];
  // RPOISON records by their fatal flag, for a test that expects each one
  int rpoison_count[2];
  bit rpoison_counted = 1'b0;
  // stalls of the error record channel and of each port's pulls
  bit err_hold = 1'b0;
  bit pull_hold[NUM_PORTS];
  // pulls a port keeps outstanding at most, as its return slots allow, or 0 for no limit
  int pull_slots = 0;
  int pulls_out[NUM_PORTS];

  // line values: the coherent value, memory, and the cpu cache of one agent group
  line_data_t exp_d [line_addr_t];
  line_mask_t exp_p [line_addr_t];
  line_data_t mem_d [line_addr_t];
  line_mask_t mem_p [line_addr_t];
  int         cpu_st[line_addr_t];

  // value history, for reads fetched again without a watch
  typedef struct {
    int         t;
    line_data_t d;
    line_mask_t p;
  } hist_t;

  hist_t hist[line_addr_t][$];

  function automatic void set_exp(line_addr_t a, line_data_t d, line_mask_t p);
    exp_d[a] = d;
    exp_p[a] = p;
    hist[a].push_back('{t: cyc, d: d, p: p});
  endfunction

  // a value the line held at some time from t0 to t1 with a poisoned byte under mask
  function automatic bit poisoned_between(line_addr_t a, int t0, int t1, line_mask_t mask);
    for (int k = hist[a].size() - 1; k >= 0; k--) begin
      if (hist[a][k].t <= t1 && (hist[a][k].p & mask) != '0) return 1'b1;
      if (hist[a][k].t <= t0) break;
    end
    return 1'b0;
  endfunction

  // a value the line held at some time from t0 to t1
  function automatic bit held_between(line_addr_t a, int t0, int t1, line_data_t d, line_mask_t p);
    for (int k = hist[a].size() - 1; k >= 0; k--) begin
      if (hist[a][k].t <= t1 && hist[a][k].d == d && hist[a][k].p == p) return 1'b1;
      if (hist[a][k].t <= t0) break;
    end
    return 1'b0;
  endfunction

  localparam int CPU_I = 0;
  localparam int CPU_S = 1;
  localparam int CPU_M = 2;

  function automatic void touch(line_addr_t a);
    if (!exp_d.exists(a)) begin
      line_data_t v;
      for (int k = 0; k < DATA_W / 32; k++) v[k*32+:32] = {a[15:0], 16'(k)} ^ 32'h3c5a_0000;
      exp_d[a]  = v;
      exp_p[a]  = '0;
      hist[a].push_back('{t: cyc, d: v, p: '0});
      mem_d[a]  = v;
      mem_p[a]  = '0;
      cpu_st[a] = CPU_I;
    end
  endfunction

  function automatic line_data_t rand_line();
    line_data_t v;
    for (int k = 0; k < DATA_W / 32; k++) v[k*32+:32] = $urandom;
    return v;
  endfunction

  function automatic line_data_t merge(line_data_t old, line_data_t nw, line_mask_t strb);
    line_data_t r;
    r = old;
    for (int b = 0; b < STRB_W; b++) if (strb[b]) r[b*8+:8] = nw[b*8+:8];
    return r;
  endfunction

  // writes of each port, by serial number
  typedef struct {
    line_addr_t addr;
    line_mask_t strb;
    line_data_t data;
    bit         poison;
    bit         owned;
    trk_idx_t   trk;
    bit         committed;
    bit         done;
    bit         abort;
    bit         cmt_sent;
    bit         cpl;
    bit         failed;
    bit         ns_done;
    bit         skip;
    int         owned_count;
    int         rel_reqs;
    int         t_owned;
    int         t_cmt;
  } wr_t;

  wr_t wr     [NUM_PORTS][SEQ_MOD];
  int  wr_tail[NUM_PORTS];
  int  wr_head[NUM_PORTS];
  int  head_t[NUM_PORTS][int];
  int  wr_cpl_count;
  int  wr_total;

  // reads of each port, by serial number
  typedef struct {
    line_addr_t addr;
    int         point;
    int         st;
    trk_idx_t   trk;
    int         refetches;
    int         t_head;
    int         t_issue;
    int         t_refetch;
    int         t_pull;
    bit         fatal;
    bit         spec;
    byte_span_t bytes;
  } rd_t;

  localparam int RD_ISSUED = 0;
  localparam int RD_PLACED = 1;
  localparam int RD_PULLING = 2;
  localparam int RD_DONE = 3;

  rd_t rd     [NUM_PORTS][RD_LINES];
  int  rd_tail[NUM_PORTS];
  int  rd_done_count;
  int  rd_done_port[NUM_PORTS];
  int  rd_total;
  int  refetch_count;
  int  second_count;
  int  rd_err_count;

  // fetch starts and data answers of each tracker, since its last read answer
  typedef struct {
    int t;
    bit memory;
  } fetch_t;

  fetch_t fetch_start[int][$];
  fetch_t fetch_data[int][$];

  // start of a refetched read's second fetch, or -1 where none is seen. The window opens at the
  // earliest snoop or memory read after the first fetch returned data, because either can supply
  // the value. The speculative memory read of a first fetch answered MODIFIED can still wait for
  // its address handshake then, so it is skipped.
  function automatic int second_fetch(int p, int s);
    int trk;
    int first;
    bit spec_owed;
    trk = int'(rd[p][s].trk);
    if (!fetch_start.exists(trk) || fetch_start[trk].size() == 0 || !fetch_data.exists(trk)) return -1;

    first = -1;
    foreach (fetch_data[trk][k]) begin
      if (first < 0 && fetch_data[trk][k].t > fetch_start[trk][0].t) first = k;
    end
    if (first < 0) return -1;

    spec_owed = rd[p][s].spec && !fetch_data[trk][first].memory;
    foreach (fetch_start[trk][k]) begin
      if (fetch_start[trk][k].t <= fetch_data[trk][first].t && fetch_start[trk][k].memory)
        spec_owed = 1'b0;
    end
    foreach (fetch_start[trk][k]) begin
      if (fetch_start[trk][k].t > fetch_data[trk][first].t) begin
        if (!(fetch_start[trk][k].memory && spec_owed)) return fetch_start[trk][k].t;
        spec_owed = 1'b0;
      end
    end
    return -1;
  endfunction

  // the slice reports no readiness, so a placed read holds its data once its tracker is ready
  function automatic bit rd_holds_data(int p, int s);
    return rd[p][s].st == RD_PLACED && dut.u_trk.u_tbl.state_r[rd[p][s].trk].name() == "TS_READY";
  endfunction

  // queue heads as the crossbar shows them
  wline_t wq_q[NUM_PORTS][$];
  rline_t rq_q[NUM_PORTS][$];

  // skip: the write skips its snoop on a coherent line, as with NS honoured
  task automatic put_write(int p, line_addr_t a, line_mask_t strb, line_data_t d, bit skip = 1'b0);
    int s;
    wline_t l;
    touch(a);
    s = wr_tail[p];
    if (s - wr_head[p] >= ORD_DEPTH) fail("testbench ordering window full");
    wr[p][s%SEQ_MOD]       = '{default: '0};
    wr[p][s%SEQ_MOD].addr  = a;
    wr[p][s%SEQ_MOD].strb  = strb;
    wr[p][s%SEQ_MOD].data  = d;
    wr[p][s%SEQ_MOD].poison = pct(wpoison_pct);
    wr[p][s%SEQ_MOD].skip  = is_ns(a) || skip;
    l = '0;
    l.port    = PORT_W'(p);
    l.addr    = a;
    l.seq     = seq_t'(s);
    l.snoop   = !wr[p][s%SEQ_MOD].skip;
    l.timeout = timeout_t'(req_tmo);
    l.strb    = strb;
    l.poison  = wr[p][s%SEQ_MOD].poison;
    l.data    = d;
    wq_q[p].push_back(l);
    wr_tail[p]++;
    wr_total++;
  endtask

  // lo and hi: the bytes of the line that the read returns
  task automatic put_read(int p, line_addr_t a, int lo = 0, int hi = LINE_BYTES - 1);
    int s;
    rline_t l;
    touch(a);
    s = rd_tail[p];
    rd[p][s%RD_LINES]       = '{default: '0};
    rd[p][s%RD_LINES].addr  = a;
    rd[p][s%RD_LINES].point = wr_tail[p];
    rd[p][s%RD_LINES].st    = RD_ISSUED;
    rd[p][s%RD_LINES].t_head = -1;
    rd[p][s%RD_LINES].t_issue = cyc;
    rd[p][s%RD_LINES].fatal = rd_fatal;
    rd[p][s%RD_LINES].spec  = spec[0];
    rd[p][s%RD_LINES].bytes = '{lo: LINE_OFFSET_W'(lo), hi: LINE_OFFSET_W'(hi)};
    l = '0;
    l.port    = PORT_W'(p);
    l.addr    = a;
    l.rd_idx  = RD_IDX_W'(s);
    l.point   = seq_t'(wr_tail[p]);
    l.snoop   = !is_ns(a);
    // a non-snooped read ahead of its ordering point is fetched with its watch fired
    l.stale   = is_ns(a) && wr_head[p] < wr_tail[p];
    l.spec    = spec[0];
    l.poison_fatal = rd_fatal;
    l.timeout = timeout_t'(req_tmo);
    l.bytes   = rd[p][s%RD_LINES].bytes;
    rq_q[p].push_back(l);
    rd_tail[p]++;
    rd_total++;
  endtask

  function automatic int find_wr(int p, seq_t s);
    for (int k = wr_tail[p] - ORD_DEPTH; k < wr_tail[p]; k++) begin
      if (k < 0) continue;
      if (seq_t'(k) == s) return k;
    end
    return -1;
  endfunction

  // ordering unit model: strict mode, fixed two-cycle message latency both ways
  typedef struct {
    int      due;
    int      port;
    commit_t c;
  } cmt_msg_t;

  typedef struct {
    int       due;
    int       port;
    rel_rsp_t r;
  } rel_msg_t;

  typedef struct {
    int       due;
    rel_req_t r;
  } rel_in_t;

  cmt_msg_t cmt_q[$];
  rel_msg_t relr_q[$];
  rel_in_t  rel_q[$];
  int       rel_count;
  int       rel_granted;
  bit       ord_stop[NUM_PORTS];

  // fabric model
  typedef struct {
    int         due;
    line_addr_t addr;
    cresp_t     c;
    sdata_t     d;
  } fab_rsp_t;

  fab_rsp_t   fab_q[$];
  int         osnp_out[line_addr_t];
  int         osnp_count[line_addr_t];
  int         osnp_hs[line_addr_t][$];
  line_addr_t fab_hold_addr;
  bit         fab_hold;
  // one line whose next SRI or SI is answered CLEAN, or answered after its timeout
  line_addr_t fault_addr;
  bit         fault_clean;
  bit         fault_late;
  bit         clean_seen;
  bit         fab_hold_all;
  int         last_cresp_cyc[line_addr_t];
  int         wpops[NUM_PORTS];
  int         rpops[NUM_PORTS];

  // inbound snoops
  typedef struct {
    bit         busy;
    line_addr_t addr;
    isnp_type_e kind;
    int         t_sent;
    iresp_e     resp;
    int         t_resp;
    bit         answered;
  } insnp_t;

  insnp_t ins[256];
  isnp_t  isnp_q[$];
  int     isnp_lat_max;
  int     ins_busy[line_addr_t];

  // memory model
  typedef struct {
    int                  due;
    logic [MEM_ID_W-1:0] id;
    line_data_t          d;
    line_mask_t          p;
    axi_resp_e           r;
  } mem_r_t;

  typedef struct {
    int                  due;
    logic [MEM_ID_W-1:0] id;
    line_addr_t          addr;
  } mem_b_t;

  mem_r_t     mr_q[$];
  int         mr_pick;
  mem_b_t     mb_q[$];
  line_addr_t maw_q[$];

  typedef struct {
    line_data_t          d;
    line_mask_t          s;
    line_mask_t          u;
    logic [MEM_ID_W-1:0] id;
  } mem_w_t;

  mem_w_t     mw_q[$];
  int         mw_count;
  int         last_w_cyc[line_addr_t];
  int         mem_b_hs[line_addr_t][$];
  int         first_ar_cyc;
  int         first_r_cyc;
  int         first_place_cyc;
  int         first_osnp_cyc;
  int         first_osnp_hs_cyc;
  int         first_snp_req_cyc;
  int         first_mrd_req_cyc;

  // read return model
  int         pull_port;
  int         pull_serial;

  function automatic bit pct(int p);
    return $urandom_range(99) < p;
  endfunction

  // one inbound snoop from the agent side
  task automatic agent_snoop(line_addr_t a, isnp_type_e k);
    isnp_t s;
    int tag;
    touch(a);
    tag = -1;
    for (int t = 0; t < 256; t++) begin
      if (!ins[t].busy) begin
        tag = t;
        break;
      end
    end
    if (tag < 0) fail("no free inbound tag");
    ins[tag] = '{busy: 1'b1, addr: a, kind: k, t_sent: -1, resp: IRESP_MISS, t_resp: -1,
                 answered: 1'b0};
    ins_busy[a] = 1;
    s.kind = k;
    s.addr = a;
    s.tag  = 8'(tag);
    isnp_q.push_back(s);
  endtask

  // cycle model
  always @(posedge clk) begin
    if (!rst_n) begin
      wq_valid      <= '0;
      rq_valid      <= '0;
      commit_valid  <= '0;
      rel_rsp_valid <= '0;
      cresp_valid   <= 1'b0;
      sdata_valid   <= 1'b0;
      isnp_valid    <= 1'b0;
      m_bvalid      <= 1'b0;
      m_rvalid      <= 1'b0;
      pull_valid    <= 1'b0;
      osnp_ready    <= 1'b0;
      m_awready     <= 1'b0;
      m_wready      <= 1'b0;
      m_arready     <= 1'b0;
      wcpl_ready    <= 1'b0;
      err_ready     <= 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) heads[p] <= '0;
    end else begin
      cyc <= cyc + 1;

      // queue pops
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wq_pop[p]) begin
          if (wq_q[p].size() == 0) fail("pop of an empty write queue");
          void'(wq_q[p].pop_front());
          wpops[p]++;
        end
        if (rq_pop[p]) begin
          if (rq_q[p].size() == 0) fail("pop of an empty read queue");
          if (rd[p][rq_q[p][0].rd_idx].t_head < 0) rd[p][rq_q[p][0].rd_idx].t_head = cyc;
          void'(rq_q[p].pop_front());
          rpops[p]++;
        end
      end

      // a pull may wait in the slice for its data, and its answer is decided at some point between
      // the pull and the answer
      if (pull_valid && pull_ready) begin
        pull_valid <= 1'b0;
        rd[pull_port][pull_serial].t_pull = cyc;
      end

      // memory writes, ordered at the data handshake
      if (m_awvalid && m_awready) begin
        if (m_awlen != '0 || m_awsize != 3'd6 || m_awburst != 2'(BURST_INCR)) fail("bad memory AW");
        maw_q.push_back(m_awaddr[ADDR_W-1:LINE_OFFSET_W]);
      end
      if (m_wvalid && m_wready) begin
        if (!m_wlast) fail("memory W without WLAST");
        mw_q.push_back('{d: m_wdata, s: m_wstrb, u: m_wuser, id: m_awid});
      end
      while (maw_q.size() > 0 && mw_q.size() > 0) begin
        line_addr_t a;
        mem_w_t w;
        a = maw_q.pop_front();
        w = mw_q.pop_front();
        touch(a);
        mem_d[a] = merge(mem_d[a], w.d, w.s);
        for (int b = 0; b < STRB_W; b++) if (w.s[b]) mem_p[a][b] = w.u[b];
        last_w_cyc[a] = cyc;
        mw_count++;
        if (trace) $display("%0d W line %h data %h strb %h", cyc, a, w.d[63:0], w.s);
        mb_q.push_back('{due: cyc + 3, id: '0, addr: a});
      end
      if (m_bvalid && m_bready) begin
        mem_b_hs[mb_q[0].addr].push_back(cyc);
        void'(mb_q.pop_front());
      end
      if (!m_bvalid || m_bready) begin
        m_bvalid <= 1'b0;
        if (!b_hold && mb_q.size() > 0 && mb_q[0].due <= cyc) begin
          m_bvalid <= 1'b1;
          m_bid    <= mb_q[0].id;
          m_bresp  <= 2'(RESP_OKAY);
        end
      end

      // memory reads, sampled at the address handshake
      if (m_arvalid && m_arready) begin
        line_addr_t a;
        a = m_araddr[ADDR_W-1:LINE_OFFSET_W];
        touch(a);
        if (first_ar_cyc < 0) first_ar_cyc = cyc;
        fetch_start[int'(m_arid)].push_back('{t: cyc, memory: 1'b1});
        mr_q.push_back('{due: cyc + (mem_rlat_max > mem_rlat ? $urandom_range(mem_rlat_max, mem_rlat) : mem_rlat),
                         id: m_arid, d: mem_d[a], p: mem_p[a],
                         r: pct(rerr_pct) ? RESP_SLVERR : RESP_OKAY});
        if (trace) $display("%0d AR line %h id %0d data %h", cyc, a, m_arid, mem_d[a][63:0]);
      end
      if (m_rvalid && m_rready) begin
        if (first_r_cyc < 0) first_r_cyc = cyc;
        if (m_rresp != 2'(RESP_OKAY)) rerr_seen[m_rid] = 1'b1;
        fetch_data[int'(m_rid)].push_back('{t: cyc, memory: 1'b1});
        mr_q.delete(mr_pick);
      end
      if (!m_rvalid || m_rready) begin
        m_rvalid <= 1'b0;
        mr_pick = 0;

        // earliest due beat whose ID has no older beat waiting
        if (mem_rlat_max > mem_rlat) begin
          bit id_seen[int];
          for (int k = 0; k < mr_q.size(); k++) begin
            if (!id_seen.exists(int'(mr_q[k].id)) && mr_q[k].due < mr_q[mr_pick].due) mr_pick = k;
            id_seen[int'(mr_q[k].id)] = 1'b1;
          end
        end
        if (mr_q.size() > 0 && mr_q[mr_pick].due <= cyc) begin
          m_rvalid <= 1'b1;
          m_rid    <= mr_q[mr_pick].id;
          m_rdata  <= mr_q[mr_pick].d;
          m_ruser  <= mr_q[mr_pick].p;
          m_rresp  <= 2'(mr_q[mr_pick].r);
          m_rlast  <= 1'b1;
        end
      end
      m_awready <= pct(mem_w_pct);
      m_wready  <= pct(mem_w_pct);
      m_arready <= pct(mem_ar_pct);

      // outbound snoops, ordered at the handshake
      if (osnp_valid && osnp_ready) begin
        line_addr_t a;
        fab_rsp_t r;
        a = osnp.addr;
        touch(a);
        if (first_osnp_hs_cyc < 0) first_osnp_hs_cyc = cyc;
        if (osnp_out.exists(a) && osnp_out[a] != 0) fail("two outbound snoops outstanding on one line");
        osnp_out[a] = 1;
        osnp_count[a] = osnp_count.exists(a) ? osnp_count[a] + 1 : 1;
        osnp_hs[a].push_back(cyc);
        if (int'(osnp.tag.trk) < RD_TRK) fetch_start[int'(osnp.tag.trk)].push_back('{t: cyc, memory: 1'b0});
        r = '{default: '0};
        r.due      = cyc + $urandom_range(snp_lat_max, snp_lat_min);
        r.addr     = a;
        r.c.tag    = osnp.tag;
        r.d.tag    = osnp.tag;
        if (cpu_st[a] == CPU_M) begin
          r.c.resp   = CRESP_MODIFIED;
          r.d.data   = exp_d[a];
          r.d.poison = exp_p[a];
          cpu_st[a]  = (osnp.kind == SNP_SR) ? CPU_S : CPU_I;
        end else if (cpu_st[a] == CPU_S && osnp.kind == SNP_SR) begin
          r.c.resp = CRESP_CLEAN;
        end else if (osnp.kind != SNP_SR && ((fault_clean && a == fault_addr) || pct(clean_pct))) begin
          fault_clean = 1'b0;
          clean_seen  = 1'b1;
          r.c.resp = CRESP_CLEAN;
        end else begin
          r.c.resp = CRESP_MISS;
          if (osnp.kind != SNP_SR) cpu_st[a] = CPU_I;
        end
        // a late answer arrives after the timeout and inside the response bound
        if (pct(late_pct) || (fault_late && a == fault_addr && osnp.kind != SNP_SR)) begin
          fault_late = 1'b0;
          r.due = cyc + req_tmo + $urandom_range(600, late_min);
          late_seen = 1'b1;
        end
        fab_q.push_back(r);
        if (trace) $display("%0d osnp %s line %h tag %h -> %s", cyc, osnp.kind.name(), a, osnp.tag, r.c.resp.name());
      end
      if (osnp_valid && first_osnp_cyc < 0) first_osnp_cyc = cyc;
      osnp_ready  <= pct(osnp_ready_pct);
      if (sdata_valid && int'(sdata.tag.trk) < RD_TRK)
        fetch_data[int'(sdata.tag.trk)].push_back('{t: cyc, memory: 1'b0});
      cresp_valid <= 1'b0;
      sdata_valid <= 1'b0;
      for (int k = 0; k < fab_q.size(); k++) begin
        if (!fab_hold_all && !(fab_hold && fab_q[k].addr == fab_hold_addr) &&
            fab_q[k].due <= cyc) begin
          cresp_valid <= 1'b1;
          cresp       <= fab_q[k].c;
          if (fab_q[k].c.resp == CRESP_MODIFIED) begin
            sdata_valid <= 1'b1;
            sdata       <= fab_q[k].d;
          end
          osnp_out[fab_q[k].addr] = 0;
          if (trace) $display("%0d cresp tag %h %s", cyc, fab_q[k].c.tag, fab_q[k].c.resp.name());
          last_cresp_cyc[fab_q[k].addr] = cyc;
          fab_q.delete(k);
          break;
        end
      end

      // ordering model
      if (evt_valid) begin
        int s;
        int p;
        p = int'(evt.port);
        s = find_wr(p, evt.seq);
        if (s < 0) fail("ownership event for an unknown write");
        if (evt.slice != SLICE_W'(SLICE)) fail("ownership event with a wrong slice");
        unique case (evt.kind)
          OEVT_OWNED: begin
            if (wr[p][s%SEQ_MOD].owned || wr[p][s%SEQ_MOD].committed) fail("OWNED twice");
            // a bridge write owns its line only while no agent keeps a copy
            if (!wr[p][s%SEQ_MOD].skip && cpu_st[wr[p][s%SEQ_MOD].addr] != CPU_I)
              fail("bridge write owns a line that an agent holds");
            wr[p][s%SEQ_MOD].t_owned = cyc;
            wr[p][s%SEQ_MOD].owned = 1'b1;
            wr[p][s%SEQ_MOD].trk   = evt.trk;
            wr[p][s%SEQ_MOD].owned_count++;
          end
          OEVT_DONE: begin
            if (!wr[p][s%SEQ_MOD].skip || !wr[p][s%SEQ_MOD].committed) fail("DONE for a snooped or uncommitted write");
            wr[p][s%SEQ_MOD].ns_done = 1'b1;
          end
          OEVT_FAILED: begin
            if (clean_pct == 0 && !clean_seen && !late_seen) fail("write failed without an injected fault");
            wr[p][s%SEQ_MOD].done   = 1'b1;
            wr[p][s%SEQ_MOD].failed = 1'b1;
          end
          default: fail("unexpected ownership event kind");
        endcase
      end
      if (rel_valid) rel_q.push_back('{due: cyc + 1, r: rel});
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit sent;
        sent = 1'b0;
        for (int k = wr_head[p]; k < wr_tail[p] && !sent; k++) begin
          if (wr[p][k%SEQ_MOD].abort && wr[p][k%SEQ_MOD].owned && !wr[p][k%SEQ_MOD].cmt_sent) begin
            commit_t c;
            wr[p][k%SEQ_MOD].cmt_sent = 1'b1;
            wr[p][k%SEQ_MOD].done     = 1'b1;
            c.kind  = CMT_ABORT;
            c.slice = SLICE_W'(SLICE);
            c.trk   = wr[p][k%SEQ_MOD].trk;
            cmt_q.push_back('{due: cyc + 2, port: p, c: c});
            sent = 1'b1;
          end
        end
        // a non-snooped write counts once its data handshake is reported
        while (wr_head[p] < wr_tail[p] &&
               ((wr[p][wr_head[p]%SEQ_MOD].committed &&
                 (!wr[p][wr_head[p]%SEQ_MOD].skip || wr[p][wr_head[p]%SEQ_MOD].ns_done)) ||
                wr[p][wr_head[p]%SEQ_MOD].done)) begin
          wr_head[p]++;
          head_t[p][wr_head[p]] = cyc;
        end
        if (!sent && !ord_stop[p] && wr_head[p] < wr_tail[p]) begin
          int s;
          s = wr_head[p];
          if (wr[p][s%SEQ_MOD].owned && !wr[p][s%SEQ_MOD].cmt_sent && !wr[p][s%SEQ_MOD].abort) begin
            commit_t c;
            line_addr_t a;
            a = wr[p][s%SEQ_MOD].addr;
            wr[p][s%SEQ_MOD].cmt_sent  = 1'b1;
            wr[p][s%SEQ_MOD].committed = 1'b1;
            wr[p][s%SEQ_MOD].t_cmt     = cyc;
            begin
              line_mask_t np;
              np = exp_p[a];
              // device bytes carry the write's poison, cpu bytes keep their marks
              for (int b = 0; b < STRB_W; b++) begin
                if (wr[p][s%SEQ_MOD].strb[b]) np[b] = wr[p][s%SEQ_MOD].poison;
              end
              set_exp(a, merge(exp_d[a], wr[p][s%SEQ_MOD].data, wr[p][s%SEQ_MOD].strb), np);
            end
            c.kind  = CMT_COMMIT;
            c.slice = SLICE_W'(SLICE);
            c.trk   = wr[p][s%SEQ_MOD].trk;
            cmt_q.push_back('{due: cyc + 2, port: p, c: c});
          end
        end
      end
      while (rel_q.size() > 0 && rel_q[0].due <= cyc) begin
        rel_in_t q;
        int s;
        int p;
        rel_rsp_t r;
        q = rel_q.pop_front();
        p = int'(q.r.port);
        s = find_wr(p, q.r.seq);
        if (s < 0) fail("release of an unknown write");
        // a release names a write that has reported OWNED and has not been released since
        if (!wr[p][s%SEQ_MOD].owned && !wr[p][s%SEQ_MOD].cmt_sent) fail("release request for a write not owned");
        rel_count++;
        wr[p][s%SEQ_MOD].rel_reqs++;
        r.trk     = q.r.trk;
        r.granted = wr[p][s%SEQ_MOD].owned && !wr[p][s%SEQ_MOD].cmt_sent;
        if (r.granted) begin
          wr[p][s%SEQ_MOD].owned = 1'b0;
          rel_granted++;
        end
        relr_q.push_back('{due: cyc + 2, port: p, r: r});
      end
      commit_valid  <= '0;
      rel_rsp_valid <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < cmt_q.size(); k++) begin
          if (cmt_q[k].port == p && cmt_q[k].due <= cyc) begin
            commit_valid[p] <= 1'b1;
            commit[p]       <= cmt_q[k].c;
            cmt_q.delete(k);
            break;
          end
        end
        for (int k = 0; k < relr_q.size(); k++) begin
          if (relr_q[k].port == p && relr_q[k].due <= cyc) begin
            rel_rsp_valid[p] <= 1'b1;
            rel_rsp[p]       <= relr_q[k].r;
            relr_q.delete(k);
            break;
          end
        end
        heads[p] <= seq_t'(wr_head[p]);
      end

      // write completions
      if (wcpl_valid && wcpl_ready) begin
        int s;
        int p;
        p = int'(wcpl.port);
        s = -1;
        for (int k = wr_head[p] - ORD_DEPTH; k < wr_tail[p]; k++) begin
          if (k >= 0 && seq_t'(k) == wcpl.seq && !wr[p][k%SEQ_MOD].cpl) begin
            s = k;
            break;
          end
        end
        if (s < 0) fail("completion for an unknown or completed write");
        if (!wr[p][s%SEQ_MOD].committed && !wr[p][s%SEQ_MOD].abort && !wr[p][s%SEQ_MOD].failed) begin
          fail("completion before commit");
        end
        if (wcpl.resp != ((wr[p][s%SEQ_MOD].abort || wr[p][s%SEQ_MOD].failed) ? RESP_SLVERR : RESP_OKAY)) begin
          fail("completion code");
        end
        wr[p][s%SEQ_MOD].cpl = 1'b1;
        wr_cpl_count++;
      end
      wcpl_ready <= pct(wcpl_ready_pct);

      // read placement reports, pulls and answers
      if (trace && pdata_valid) $display("%0d pdata port %0d idx %0d refetch %0d data %h", cyc, pdata.port, pdata.rd_idx, pdata.refetch, pdata.data[63:0]);
      if (trace && dut.ilk_rsp_valid) $display("%0d ilk_rsp entry %0d res %s w %0d", cyc, dut.ilk_rsp.entry, dut.ilk_rsp.res.name(), dut.ilk_rsp.w);
      if (trace && dut.ilk_valid && dut.ilk_ready) $display("%0d ilk entry %0d", cyc, dut.ilk.entry);
      if (trace && dut.u_own.hold_valid) $display("%0d hold w %0d entry %0d ost %0d", cyc, dut.u_own.hold_w, dut.u_own.hold_entry, dut.u_own.ost_r[dut.u_own.hold_w]);
      if (trace && (dut.u_own.ans_rel != 0 || dut.u_own.ans_miss != 0 || dut.u_own.retry != 0)) $display("%0d ans rel %h miss %h retry %h", cyc, dut.u_own.ans_rel, dut.u_own.ans_miss, dut.u_own.retry);
      if (trace && cyc % 50 == 0) begin
        int nw;
        nw = 0;
        for (int i = RD_TRK; i < RD_TRK + WR_TRK; i++) if (dut.u_trk.u_tbl.state_r[i] != 0) nw++;
        $display("%0d write trackers in use %0d cnt %0d %0d %0d %0d can %b", cyc, nw, dut.u_trk.u_adm.u_wr_quota.count_r[0],
                 dut.u_trk.u_adm.u_wr_quota.count_r[1], dut.u_trk.u_adm.u_wr_quota.count_r[2], dut.u_trk.u_adm.u_wr_quota.count_r[3], dut.u_trk.u_adm.u_wr_quota.o_can);
      end
      if (trace && dut.snp_rsp_valid) $display("%0d snp_rsp trk %0d %s", cyc, dut.snp_rsp.trk, dut.snp_rsp.kind.name());
      if (trace && evt_valid) $display("%0d evt %s port %0d seq %0d trk %0d", cyc, evt.kind.name(), evt.port, evt.seq, evt.trk);
      if (trace && dut.u_trk.u_srch.p2_v_r) $display("%0d p2 op %s idx %0d line %h match %h", cyc, dut.u_trk.u_srch.p2_op_r.name(), dut.u_trk.u_srch.p2_idx_r, dut.u_trk.keys[dut.u_trk.u_srch.p2_idx_r], dut.u_trk.snp_match);
      if (trace && dut.u_trk.u_adm.s2_v_r) $display("%0d s2 idx %0d new %0d line %h match %h", cyc, dut.u_trk.u_adm.s2_idx_r, dut.u_trk.u_adm.s2_new_r, dut.u_trk.keys[dut.u_trk.u_adm.s2_idx_r], dut.u_trk.req_match);
      if (trace && pull_valid && pull_ready) $display("%0d pull port %0d idx %0d trk %0d", cyc, pull.port, pull.rd_idx, pull.trk);
      if (trace && iresp_valid) $display("%0d iresp tag %0d %s", cyc, iresp.tag, iresp.resp.name());
      if (trace && isnp_valid && isnp_ready) $display("%0d isnp tag %0d %s line %h", cyc, isnp.tag, isnp.kind.name(), isnp.addr);
      if (trace && place_valid) $display("%0d place port %0d idx %0d trk %0d", cyc, place.port, place.rd_idx, place.trk);
      if (trace && m_rvalid && m_rready) $display("%0d R id %0d data %h", cyc, m_rid, m_rdata[63:0]);
      if (place_valid && place_ready) begin
        int p;
        int s;
        p = int'(place.port);
        s = int'(place.rd_idx);
        if (first_place_cyc < 0) first_place_cyc = cyc;
        if (rd[p][s].st != RD_ISSUED) fail("placement report for a read not in flight");
        if (place.slice != SLICE_W'(SLICE)) fail("placement report with a wrong slice");
        rd[p][s].trk = place.trk;
        rd[p][s].st  = RD_PLACED;
      end
      place_ready <= 1'b1;
      if (pdata_valid && pdata_ready) begin
        int p;
        int s;
        p = int'(pdata.port);
        s = int'(pdata.rd_idx);
        if (rd[p][s].st != RD_PULLING || rd[p][s].t_pull < 0) fail("answer without its pull");
        pulls_out[p]--;
        if (pdata.refetch) begin
          rd[p][s].st = RD_PLACED;
          rd[p][s].refetches++;
          rd[p][s].t_refetch = cyc;
          refetch_count++;
          if (rd[p][s].refetches > 1) fail("second refetch of one read");
        end else begin
          int second;

          // a second fetch is returned without a watch, so it must start after the ordering point
          second = -1;
          if (rd[p][s].refetches > 0) begin
            second = second_fetch(p, s);
            if (second >= 0 && head_t[p].exists(rd[p][s].point) && second < head_t[p][rd[p][s].point]) begin
              $display("read port %0d idx %0d trk %0d: second fetch at %0d, ordering point passed at %0d",
                       p, s, rd[p][s].trk, second, head_t[p][rd[p][s].point]);
              fail("second fetch started before the read's ordering point");
            end
            if (second >= 0) second_count++;
            else second = rd[p][s].t_refetch;
          end
          fetch_start.delete(int'(rd[p][s].trk));
          fetch_data.delete(int'(rd[p][s].trk));

          if (pdata.resp != RESP_OKAY) begin
            int t0;
            t0 = rd[p][s].refetches > 0 ? second : rd[p][s].t_issue;
            if (!((late_seen && pdata.resp == RESP_SLVERR) ||
                  (rerr_seen[rd[p][s].trk] && pdata.resp == RESP_SLVERR) ||
                  (rd[p][s].fatal && pdata.resp == RESP_SLVERR &&
                   poisoned_between(rd[p][s].addr, t0, cyc, span_mask(rd[p][s].bytes))))) begin
              fail("read failed");
            end
            if (pdata.data != '0 || pdata.poison != '0) fail("failed read answered with data");
            rerr_seen[rd[p][s].trk] = 1'b0;
            rd_err_count++;
            rd[p][s].st = RD_DONE;
            rd_done_count++;
            rd_done_port[p]++;
          end else begin
            line_addr_t a;
            int t0;
            a = rd[p][s].addr;
            // a first fetch holds a value the line had between the read's ordering point and its
            // answer, and a second fetch one it had since the second fetch started
            t0 = rd[p][s].t_issue;
            if (head_t[p].exists(rd[p][s].point) && head_t[p][rd[p][s].point] > t0)
              t0 = head_t[p][rd[p][s].point];
            if (rd[p][s].refetches > 0) t0 = second;
            if (rd[p][s].fatal && (pdata.poison & span_mask(rd[p][s].bytes)) != '0)
              fail("poisoned data returned under the fatal policy");
            if (!held_between(a, t0, cyc, pdata.data, pdata.poison)) begin
              $display("read port %0d idx %0d line %h trk %0d refetches %0d: got %h exp %h mem %h", p, s, a,
                       rd[p][s].trk, rd[p][s].refetches, pdata.data[63:0], exp_d[a][63:0],
                       mem_d[a][63:0]);
              fail("read data is not the line's value");
            end
            rd[p][s].st = RD_DONE;
            rd_done_count++;
            rd_done_port[p]++;
          end
        end
      end
      pdata_ready <= 1'b1;
      err_ready   <= !err_hold;
      // pulls leave one per cycle and may wait in the slice for their data
      if (!pull_valid || pull_ready) begin
        bit picked;
        picked = 1'b0;
        for (int p = 0; p < NUM_PORTS && !picked; p++) begin
          for (int k = 0; k < RD_LINES && !picked; k++) begin
            if (rd[p][k].st == RD_PLACED && wr_head[p] >= rd[p][k].point && !pull_hold[p] &&
                (pull_slots == 0 || pulls_out[p] < pull_slots)) begin
              picked          = 1'b1;
              pull_port       = p;
              pull_serial     = k;
              rd[p][k].st     = RD_PULLING;
              rd[p][k].t_pull = -1;
              pulls_out[p]++;
              pull_valid  <= 1'b1;
              pull.port   <= PORT_W'(p);
              pull.rd_idx <= RD_IDX_W'(k);
              pull.slice  <= SLICE_W'(SLICE);
              pull.trk    <= rd[p][k].trk;
            end
          end
        end
      end

      // inbound snoops and their answers; memory must hold the line's value
      if (isnp_valid && isnp_ready) begin
        ins[isnp.tag].t_sent = cyc;
        void'(isnp_q.pop_front());
      end
      if (iresp_valid) begin
        int t;
        line_addr_t a;
        t = int'(iresp.tag);
        if (!ins[t].busy || ins[t].t_sent < 0 || ins[t].answered) fail("inbound answer without a snoop");
        a = ins[t].addr;
        if (cyc - ins[t].t_sent > isnp_lat_max) isnp_lat_max = cyc - ins[t].t_sent;
        if (cyc - ins[t].t_sent > isnp_lim) fail("inbound snoop answered late");
        if (mem_d[a] != exp_d[a] || mem_p[a] != exp_p[a]) fail("memory stale at the inbound answer");
        ins[t].answered = 1'b1;
        ins[t].resp     = iresp.resp;
        ins[t].t_resp   = cyc;
        ins[t].busy     = 1'b0;
        ins_busy[a]     = 0;
        if (ins[t].kind == ISNP_INVALIDATE) begin
          cpu_st[a] = CPU_M;
        end else if (cpu_st[a] == CPU_I) begin
          cpu_st[a] = CPU_S;
        end
      end
      if (!isnp_valid || isnp_ready) begin
        isnp_valid <= 1'b0;
        if (isnp_q.size() > 0) begin
          isnp_valid <= 1'b1;
          isnp       <= isnp_q[0];
        end
      end

      // queue heads
      for (int p = 0; p < NUM_PORTS; p++) begin
        wq_valid[p] <= wq_q[p].size() > 0;
        if (wq_q[p].size() > 0) wq[p] <= wq_q[p][0];
        rq_valid[p] <= rq_q[p].size() > 0;
        if (rq_q[p].size() > 0) rq[p] <= rq_q[p][0];
      end

      if (err_valid && err_ready) begin
        if (!(err.code == ERR_CLEAN_INV && (clean_pct > 0 || clean_seen)) && !(err.code == ERR_TIMEOUT && late_seen) &&
            !(err.code == ERR_MEM_SLVERR && rerr_pct > 0) &&
            !(err.code == ERR_RPOISON && wpoison_pct > 0 && !err.fatal) &&
            !(err.code == ERR_RPOISON && rd_fatal && err.fatal) &&
            !(err.code == ERR_RPOISON && rpoison_counted)) begin
          $display("error event %s", err.code.name());
          fail("unexpected error event");
        end
        err_count[err.code] = err_count.exists(err.code) ? err_count[err.code] + 1 : 1;
        if (err.code == ERR_RPOISON) rpoison_count[err.fatal]++;
      end
    end
  end

  // the cpu writes a line it holds modified
  task automatic cpu_store(line_addr_t a);
    if (cpu_st[a] != CPU_M) fail("cpu store without ownership");
    set_exp(a, rand_line(), '0);
  endtask

  // the cpu writes a modified line back
  task automatic cpu_evict(line_addr_t a);
    if (cpu_st[a] == CPU_M) begin
      mem_d[a] = exp_d[a];
      mem_p[a] = exp_p[a];
    end
    cpu_st[a] = CPU_I;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_done();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wq_q[p].size() != 0 || rq_q[p].size() != 0) return 1'b0;
    end
    if (isnp_q.size() != 0) return 1'b0;
    for (int t = 0; t < 256; t++) if (ins[t].busy) return 1'b0;
    return wr_cpl_count == wr_total && rd_done_count == rd_total;
  endfunction

  task automatic drain(int limit);
    int n;
    n = 0;
    while (!all_done()) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        $display("writes %0d/%0d reads %0d/%0d", wr_cpl_count, wr_total, rd_done_count, rd_total);
        for (int p = 0; p < NUM_PORTS; p++) begin
          $display("port %0d head %0d tail %0d queue w %0d r %0d", p, wr_head[p], wr_tail[p],
                   wq_q[p].size(), rq_q[p].size());
          for (int k = wr_head[p]; k < wr_tail[p]; k++) begin
            $display("  write %0d line %h owned %0d trk %0d committed %0d cpl %0d", k,
                     wr[p][k%SEQ_MOD].addr, wr[p][k%SEQ_MOD].owned, wr[p][k%SEQ_MOD].trk,
                     wr[p][k%SEQ_MOD].committed, wr[p][k%SEQ_MOD].cpl);
          end
          for (int k = 0; k < RD_LINES; k++) begin
            if (rd[p][k].st != RD_DONE) $display("  read %0d line %h st %0d trk %0d point %0d", k,
                                                 rd[p][k].addr, rd[p][k].st, rd[p][k].trk, rd[p][k].point);
          end
        end
        for (int t = 0; t < 256; t++) if (ins[t].busy) $display("  inbound %0d line %h sent %0d", t, ins[t].addr, ins[t].t_sent);
        for (int e = 0; e < INSNP_DEPTH; e++) $display("  entry %0d state %0d tag %0d", e, dut.u_own.u_isnp.st_r[e], dut.u_own.u_isnp.req_r[e].tag);
        for (int w = 0; w < WR_TRK; w++) $display("  own %0d state %0d ins %0d/%0d ans_wait %0d", w, dut.u_own.ost_r[w], dut.u_own.ins_v_r[w], dut.u_own.ins_e_r[w], dut.u_own.ans_wait_r[w]);
        for (int i = 0; i < RD_TRK + WR_TRK; i++) begin
          $display("  trk %0d state %s tok %0d hov %0d wait %0d line %h", i, dut.u_trk.u_tbl.state_r[i].name(),
                   dut.u_trk.u_tbl.tok_r[i], dut.u_trk.u_tbl.hov_r[i], dut.u_trk.u_tbl.waiters_r[i], dut.u_trk.keys[i]);
        end
        fail("requests did not complete");
      end
    end
    n = 0;
    while (!idle) begin
      @(posedge clk);
      n++;
      // a snoop quarantine lasts the response bound after its handshake
      if (n > (late_seen ? RESP_BOUND + 400 : 200)) fail("slice not idle after the last completion");
    end
  endtask

  task automatic check_memory();
    foreach (exp_d[a]) begin
      if (cpu_st[a] != CPU_M && (mem_d[a] != exp_d[a] || mem_p[a] != exp_p[a])) begin
        $display("line %h mem %h exp %h", a, mem_d[a][63:0], exp_d[a][63:0]);
        fail("memory does not hold the line's value at the end");
      end
    end
  endtask

  // lines of a non-snooped window
  function automatic bit is_ns(line_addr_t a);
    return a >= line_addr_t'(32'h0008_0000) && a < line_addr_t'(32'h0009_0000);
  endfunction

  function automatic line_addr_t ns_line_of(int k);
    return line_of(k + (32'h0004_0000 / 4));
  endfunction

  function automatic line_addr_t line_of(int k);
    // every line of the slice under test
    line_addr_t a;
    a = line_addr_t'(32'h0004_0000 + k * 4);
    for (int j = 0; j < 4; j++) begin
      if (slice_of(a) == SLICE_W'(SLICE)) return a;
      a = a + 1'b1;
    end
    return a;
  endfunction

`include "tb_slice_tests.svh"
`include "tb_slice_perf.svh"

  initial begin
    int seed_dummy;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    void'($value$plusargs("snp_lat_min=%d", snp_lat_min));
    void'($value$plusargs("snp_lat_max=%d", snp_lat_max));
    void'($value$plusargs("mem_rlat=%d", mem_rlat));
    void'($value$plusargs("mem_rlat_max=%d", mem_rlat_max));
    void'($value$plusargs("mem_w_pct=%d", mem_w_pct));
    void'($value$plusargs("osnp_ready_pct=%d", osnp_ready_pct));
    void'($value$plusargs("wcpl_ready_pct=%d", wcpl_ready_pct));
    void'($value$plusargs("spec=%d", spec));
    void'($value$plusargs("clean_pct=%d", clean_pct));
    void'($value$plusargs("late_pct=%d", late_pct));
    void'($value$plusargs("tmo=%d", req_tmo));
    void'($value$plusargs("rerr_pct=%d", rerr_pct));
    void'($value$plusargs("wpoison_pct=%d", wpoison_pct));
    void'($value$plusargs("pull_slots=%d", pull_slots));
    trace = $test$plusargs("trace");
    seed_dummy        = $urandom;
    first_ar_cyc      = -1;
    first_r_cyc       = -1;
    first_place_cyc   = -1;
    first_osnp_cyc    = -1;
    first_osnp_hs_cyc = -1;
    first_snp_req_cyc = -1;
    first_mrd_req_cyc = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_tail[p] = 0;
      wr_head[p] = 0;
      head_t[p].delete();
      rd_tail[p] = 0;
      ord_stop[p] = 1'b0;
      for (int k = 0; k < RD_LINES; k++) rd[p][k].st = RD_DONE;
    end
    fetch_start.delete();
    fetch_data.delete();
    second_count = 0;
    for (int t = 0; t < 256; t++) ins[t].busy = 1'b0;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_test();
    check_memory();
    $display("writes %0d reads %0d refetches %0d (second fetch seen %0d) releases %0d/%0d inbound max %0d cycles",
             wr_total, rd_total, refetch_count, second_count, rel_granted, rel_count, isnp_lat_max);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (rst_n);
    repeat (WATCHDOG) @(posedge clk);
    fail("watchdog");
  end

endmodule
