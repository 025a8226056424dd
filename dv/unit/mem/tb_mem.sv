module tb_mem;
  import bhm_pkg::*;

  localparam int SLICE = 1;
  localparam int WATCHDOG = 200000;
  localparam int LINES = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic                  rd_valid;
  logic                  rd_ready;
  mrd_req_t              rd;
  logic                  rd_rsp_valid;
  mrd_rsp_t              rd_rsp;
  logic                  osnp_valid;
  logic                  osnp_ready;
  osnp_t                 osnp;
  logic                  osnp_spec;
  logic                  spec_room;
  logic                  wr_valid;
  logic                  wr_ready;
  mwr_req_t              wr;
  logic                  wr_hs_valid;
  mwr_hs_t               wr_hs;
  logic                  wr_rsp_valid;
  mwr_rsp_t              wr_rsp;
  logic                  awvalid;
  logic                  awready;
  logic [MEM_ID_W-1:0]   awid;
  logic [ADDR_W-1:0]     awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [1:0]            awburst;
  logic                  wvalid;
  logic                  wready;
  logic [DATA_W-1:0]     wdata;
  logic [STRB_W-1:0]     wstrb;
  logic                  wlast;
  logic [STRB_W-1:0]     wuser;
  logic                  bvalid;
  logic                  bready;
  logic [MEM_ID_W-1:0]   bid;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [MEM_ID_W-1:0]   arid;
  logic [ADDR_W-1:0]     araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [1:0]            arburst;
  logic                  rvalid;
  logic                  rready;
  logic [MEM_ID_W-1:0]   rid;
  logic [DATA_W-1:0]     rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic [STRB_W-1:0]     ruser;
  logic                  err_valid;
  logic                  err_ready;
  err_evt_t              err;
  logic                  idle;

  bhm_mem #(
    .SLICE(SLICE)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_rd_valid    (rd_valid),
    .o_rd_ready    (rd_ready),
    .i_rd          (rd),
    .o_rd_rsp_valid(rd_rsp_valid),
    .o_rd_rsp      (rd_rsp),
    .i_osnp_valid  (osnp_valid),
    .i_osnp_ready  (osnp_ready),
    .i_osnp        (osnp),
    .i_osnp_spec   (osnp_spec),
    .o_spec_room   (spec_room),
    .i_wr_valid    (wr_valid),
    .o_wr_ready    (wr_ready),
    .i_wr          (wr),
    .o_wr_hs_valid (wr_hs_valid),
    .o_wr_hs       (wr_hs),
    .o_wr_rsp_valid(wr_rsp_valid),
    .o_wr_rsp      (wr_rsp),
    .o_m_awvalid   (awvalid),
    .i_m_awready   (awready),
    .o_m_awid      (awid),
    .o_m_awaddr    (awaddr),
    .o_m_awlen     (awlen),
    .o_m_awsize    (awsize),
    .o_m_awburst   (awburst),
    .o_m_wvalid    (wvalid),
    .i_m_wready    (wready),
    .o_m_wdata     (wdata),
    .o_m_wstrb     (wstrb),
    .o_m_wlast     (wlast),
    .o_m_wuser     (wuser),
    .i_m_bvalid    (bvalid),
    .o_m_bready    (bready),
    .i_m_bid       (bid),
    .i_m_bresp     (bresp),
    .o_m_arvalid   (arvalid),
    .i_m_arready   (arready),
    .o_m_arid      (arid),
    .o_m_araddr    (araddr),
    .o_m_arlen     (arlen),
    .o_m_arsize    (arsize),
    .o_m_arburst   (arburst),
    .i_m_rvalid    (rvalid),
    .o_m_rready    (rready),
    .i_m_rid       (rid),
    .i_m_rdata     (rdata),
    .i_m_rresp     (rresp),
    .i_m_rlast     (rlast),
    .i_m_ruser     (ruser),
    .o_err_valid   (err_valid),
    .i_err_ready   (err_ready),
    .o_err         (err),
    .o_idle        (idle)
  );

  // knobs
  int num_reads;
  int num_writes;
  int rd_pct;
  int wr_pct;
  int urgent_pct;
  int arready_pct;
  int awready_pct;
  int wready_pct;
  int bdelay_max;
  int rdelay_max;
  int rerr_pct;
  int berr_pct;
  int err_ready_pct;
  int min_rate_pct;
  int reset_at;
  int reset_len;
  int spec_pct;
  int osnp_ready_pct;

  typedef struct {
    line_data_t data;
    line_mask_t poison;
  } line_t;

  typedef struct {
    mwr_req_t req;
    int       accepted;
    int       serial;
  } wreq_t;

  typedef struct {
    trk_idx_t   trk;
    axi_resp_e  resp;
    line_data_t data;
    line_mask_t poison;
    int         due;
  } rbeat_t;

  typedef struct {
    trk_idx_t  trk;
    mwr_kind_e kind;
    axi_resp_e resp;
    int        due;
  } bbeat_t;

  // slave memory
  line_t      memory     [line_addr_t];
  line_addr_t line_pool  [LINES];

  // reads
  bit         rd_out     [NUM_TRK];
  line_addr_t rd_addr    [NUM_TRK];
  bit         ar_seen    [NUM_TRK];
  rbeat_t     r_pending  [$];
  rbeat_t     r_sent     [NUM_TRK];
  bit         r_sent_v;
  rbeat_t     r_last;

  // writes: accepted and not yet on aw, by class
  wreq_t      wq_normal  [$];
  wreq_t      wq_urgent  [$];
  wreq_t      aw_order   [$];
  wreq_t      w_order    [$];
  bbeat_t     b_pending  [$];
  bbeat_t     b_sent     [$];
  wreq_t      hs_expect  [$];
  int         hs_due     [$];

  int         cyc;
  int         reads_issued;
  int         reads_done;
  int         writes_issued;
  int         writes_done;
  int         serial;
  bit         hold_rd;
  bit         hold_wr;
  bit         hold_snp;
  trk_idx_t   snp_trk;
  int         spec_hs_at [NUM_TRK];
  bit         spec_of    [NUM_TRK];
  bit         ar_prev_valid;
  bit         ar_prev_hs;
  int         spec_lat_max;
  int         spec_reads;
  int         spec_timed;
  bit         aw_prev_valid;
  bit         aw_prev_hs;
  int         ar_count;
  int         aw_total;
  int         taken;
  int         aw_count;
  int         exp_err[string];
  int         got_err[string];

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

  function automatic line_mask_t rand_mask();
    return {$urandom, $urandom};
  endfunction

  function automatic line_t read_line(line_addr_t a);
    line_t l;
    if (memory.exists(a)) return memory[a];
    l.data   = '0;
    l.poison = '0;
    return l;
  endfunction

  function automatic axi_resp_e rand_err(int pct);
    if (!chance(pct)) return RESP_OKAY;
    return chance(50) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  function automatic string err_key(err_code_e code, logic [ADDR_W-1:0] addr);
    return $sformatf("%s@%h", code.name(), addr);
  endfunction

  function automatic void note_err(err_code_e code, line_addr_t a);
    exp_err[err_key(code, {a, 6'b0})]++;
  endfunction

  // slave write: bytes under strobe, with their poison marks
  function automatic void apply_write(wreq_t w);
    line_t l;
    l = read_line(w.req.addr);
    for (int b = 0; b < STRB_W; b++) begin
      if (w.req.strb[b]) begin
        l.data[b*8+:8] = w.req.data[b*8+:8];
        l.poison[b]    = w.req.poison[b];
      end
    end
    memory[w.req.addr] = l;
  endfunction

  // everything outstanding is abandoned by a reset, and records in flight are lost; the
  // slave memory keeps its contents
  function automatic void clear_model();
    for (int t = 0; t < NUM_TRK; t++) begin
      rd_out[t]  = 1'b0;
      ar_seen[t] = 1'b0;
    end
    r_pending.delete();
    r_sent_v = 1'b0;
    wq_normal.delete();
    wq_urgent.delete();
    aw_order.delete();
    w_order.delete();
    b_pending.delete();
    b_sent.delete();
    hs_expect.delete();
    hs_due.delete();
    exp_err.delete();
    got_err.delete();
    reads_done    = reads_issued;
    writes_done   = writes_issued;
    hold_rd       = 1'b0;
    hold_wr       = 1'b0;
    hold_snp      = 1'b0;
    ar_prev_valid = 1'b0;
    ar_prev_hs    = 1'b0;
    aw_prev_valid = 1'b0;
    aw_prev_hs    = 1'b0;
    aw_total      = 0;
    taken         = 0;
  endfunction

  initial begin
    if (!$value$plusargs("reads=%d", num_reads)) num_reads = 3000;
    if (!$value$plusargs("writes=%d", num_writes)) num_writes = 3000;
    if (!$value$plusargs("rd_pct=%d", rd_pct)) rd_pct = 50;
    if (!$value$plusargs("wr_pct=%d", wr_pct)) wr_pct = 50;
    if (!$value$plusargs("urgent_pct=%d", urgent_pct)) urgent_pct = 20;
    if (!$value$plusargs("arready_pct=%d", arready_pct)) arready_pct = 70;
    if (!$value$plusargs("awready_pct=%d", awready_pct)) awready_pct = 70;
    if (!$value$plusargs("wready_pct=%d", wready_pct)) wready_pct = 70;
    if (!$value$plusargs("bdelay=%d", bdelay_max)) bdelay_max = 40;
    if (!$value$plusargs("rdelay=%d", rdelay_max)) rdelay_max = 60;
    if (!$value$plusargs("rerr_pct=%d", rerr_pct)) rerr_pct = 0;
    if (!$value$plusargs("berr_pct=%d", berr_pct)) berr_pct = 0;
    if (!$value$plusargs("err_ready_pct=%d", err_ready_pct)) err_ready_pct = 100;
    if (!$value$plusargs("min_rate_pct=%d", min_rate_pct)) min_rate_pct = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 2;
    if (!$value$plusargs("spec_pct=%d", spec_pct)) spec_pct = 0;
    if (!$value$plusargs("osnp_ready_pct=%d", osnp_ready_pct)) osnp_ready_pct = 70;
    if (!$value$plusargs("spec_lat_max=%d", spec_lat_max)) spec_lat_max = 0;

    for (int i = 0; i < LINES; i++) line_pool[i] = {$urandom, $urandom};

    rd_valid  = 1'b0;
    rd        = '0;
    osnp_valid = 1'b0;
    osnp_ready = 1'b0;
    osnp       = '0;
    osnp_spec  = 1'b0;
    wr_valid  = 1'b0;
    wr        = '0;
    awready   = 1'b0;
    wready    = 1'b0;
    bvalid    = 1'b0;
    bid       = '0;
    bresp     = '0;
    arready   = 1'b0;
    rvalid    = 1'b0;
    rid       = '0;
    rdata     = '0;
    rresp     = '0;
    rlast     = 1'b0;
    ruser     = '0;
    err_ready = 1'b0;
    cyc       = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      @(posedge clk);
      cyc++;
      if (cyc > WATCHDOG) begin
        $display("reads %0d/%0d writes %0d/%0d", reads_done, reads_issued, writes_done,
                 writes_issued);
        fail("watchdog: test did not finish");
      end
      // reset in mid-traffic: every valid and ready output stays low while it is seen
      if (reset_at != 0 && cyc == reset_at) rst_n <= 1'b0;
      if (reset_at != 0 && cyc > reset_at && cyc <= reset_at + reset_len + 1) begin
        if (cyc == reset_at + 1) clear_model();
        if (cyc >= reset_at + 2 && (rd_ready || wr_ready || rd_rsp_valid || wr_hs_valid || wr_rsp_valid
            || awvalid || wvalid || bready || arvalid || rready || err_valid))
          fail("output valid or ready during reset");
        if (cyc == reset_at + reset_len) rst_n <= 1'b1;
        rd_valid <= 1'b0;
        wr_valid <= 1'b0;
        osnp_valid <= 1'b0;
        rvalid   <= 1'b0;
        bvalid   <= 1'b0;
        continue;
      end
      if (cyc > 2 && (reset_at == 0 || cyc > reset_at + reset_len + 2) && !rready)
        fail("rready low after reset");

      // read requests and ar
      if (rd_valid && rd_ready) begin
        spec_of[rd.trk] = 1'b0;
        rd_out[rd.trk]  = 1'b1;
        rd_addr[rd.trk] = rd.addr;
        ar_seen[rd.trk] = 1'b0;
        hold_rd         = 1'b0;
        reads_issued++;
      end
      // a speculative read becomes outstanding at its snoop's handshake, never before
      if (osnp_valid && osnp_ready) begin
        if (osnp_spec) begin
          rd_out[osnp.tag.trk]     = 1'b1;
          rd_addr[osnp.tag.trk]    = osnp.addr;
          ar_seen[osnp.tag.trk]    = 1'b0;
          spec_hs_at[osnp.tag.trk] = cyc;
          spec_of[osnp.tag.trk]    = 1'b1;
          spec_reads++;
          reads_issued++;
        end
        hold_snp = 1'b0;
      end
      // with the address channel free, a speculative read leaves right after its snoop
      if (arvalid && (!ar_prev_valid || ar_prev_hs) && 32'(arid) < NUM_TRK && spec_of[arid] &&
          spec_lat_max > 0 && cyc - spec_hs_at[arid] > spec_lat_max)
        fail($sformatf("speculative ar %0d cycles after its snoop", cyc - spec_hs_at[arid]));
      if (arvalid && (!ar_prev_valid || ar_prev_hs) && 32'(arid) < NUM_TRK && spec_of[arid])
        spec_timed++;
      ar_prev_valid = arvalid;
      ar_prev_hs    = arvalid && arready;
      if (arvalid && arready) begin
        rbeat_t r;
        line_t  l;
        if (32'(arid) >= NUM_TRK || !rd_out[arid] || ar_seen[arid]) fail("ar for no waiting read");
        if (araddr != {rd_addr[arid], 6'b0}) fail("ar address differs from the request");
        if (arlen != 0 || arsize != 3'd6 || arburst != 2'(BURST_INCR))
          fail("ar is not one 64-byte incr beat");
        ar_seen[arid] = 1'b1;
        ar_count++;
        l        = read_line(rd_addr[arid]);
        r.trk    = arid;
        r.resp   = rand_err(rerr_pct);
        r.data   = l.data;
        r.poison = l.poison;
        r.due    = cyc + 2 + urand(rdelay_max);
        if (r.resp != RESP_OKAY) begin
          r.data   = rand_data();
          r.poison = '0;
          note_err((r.resp == RESP_DECERR) ? ERR_MEM_DECERR : ERR_MEM_SLVERR, rd_addr[arid]);
        end
        r_pending.push_back(r);
      end

      // read data out of the master, one cycle after r
      if (r_sent_v) begin
        if (!rd_rsp_valid) fail("r beat not passed on");
        if (rd_rsp.trk != r_last.trk || rd_rsp.resp != r_last.resp || rd_rsp.data != r_last.data
            || rd_rsp.poison != r_last.poison)
          fail($sformatf("read response for tracker %0d differs from r", r_last.trk));
        rd_out[r_last.trk] = 1'b0;
        reads_done++;
      end else if (rd_rsp_valid) begin
        fail("read response without r");
      end
      r_sent_v = rvalid && rready;
      if (r_sent_v) begin
        r_last.trk    = rid;
        r_last.resp   = axi_resp_e'(rresp);
        r_last.data   = rdata;
        r_last.poison = ruser;
      end

      // write requests
      if (wr_valid && wr_ready) begin
        wreq_t w;
        w.req      = wr;
        w.accepted = cyc;
        w.serial   = serial++;
        if (wr.urgent) wq_urgent.push_back(w);
        else wq_normal.push_back(w);
        hold_wr = 1'b0;
        writes_issued++;
      end

      // a new aw was chosen in the cycle before the previous edge
      if (awvalid && (!aw_prev_valid || aw_prev_hs)) begin
        wreq_t w;
        if (awid != '0 || awlen != 0 || awsize != 3'd6 || awburst != 2'(BURST_INCR))
          fail("aw is not one 64-byte incr beat with the write id");
        // chosen at the previous edge from the writes accepted up to the edge before, or, when
        // none waited, the write accepted at the previous edge itself
        if (wq_urgent.size() != 0 && wq_urgent[0].accepted <= cyc - 2) w = wq_urgent.pop_front();
        else if (wq_normal.size() != 0 && wq_normal[0].accepted <= cyc - 2)
          w = wq_normal.pop_front();
        else if (wq_urgent.size() != 0 && wq_urgent[0].accepted == cyc - 1)
          w = wq_urgent.pop_front();
        else if (wq_normal.size() != 0 && wq_normal[0].accepted == cyc - 1)
          w = wq_normal.pop_front();
        else fail("aw without a waiting write");
        if (awaddr != {w.req.addr, 6'b0})
          fail($sformatf("aw address is not that of write %0d, the next in priority order", w.serial
               ));
        aw_order.push_back(w);
      end
      aw_prev_valid = awvalid;
      aw_prev_hs    = awvalid && awready;
      if (awvalid && awready) begin
        aw_count++;
        aw_total++;
      end

      // w beats pair with aw in order; the slave writes when both are in
      if (wvalid && wready) begin
        wreq_t w;
        if (aw_order.size() == 0) fail("w before its aw was chosen");
        w = aw_order.pop_front();
        if (wdata != w.req.data || wstrb != w.req.strb || wuser != w.req.poison || !wlast)
          fail($sformatf("w beat differs from write %0d", w.serial));
        w_order.push_back(w);
      end

      // data handshake reports, one cycle after the later of aw and w
      if (hs_expect.size() != 0 && hs_due[0] < cyc) fail("data handshake report missing");
      if (wr_hs_valid) begin
        wreq_t w;
        if (hs_expect.size() == 0 || hs_due[0] != cyc)
          fail("data handshake report without aw and w");
        w = hs_expect.pop_front();
        void'(hs_due.pop_front());
        if (wr_hs.trk != w.req.trk || wr_hs.kind != w.req.kind)
          fail("data handshake report for the wrong write");
      end

      // slave takes a write once its aw and w have both passed
      if (w_order.size() != 0 && aw_total > taken) begin
        wreq_t  w;
        bbeat_t b;
        w = w_order.pop_front();
        b.trk  = w.req.trk;
        b.kind = w.req.kind;
        b.resp = rand_err(berr_pct);
        b.due  = cyc + 1 + urand(bdelay_max);
        if (b.resp == RESP_OKAY) apply_write(w);
        else if (w.req.kind == MWR_REFRESH) note_err(ERR_REFRESH, w.req.addr);
        else note_err((b.resp == RESP_DECERR) ? ERR_MEM_DECERR : ERR_MEM_SLVERR, w.req.addr);
        b_pending.push_back(b);
        hs_expect.push_back(w);
        hs_due.push_back(cyc + 1);
        taken++;
      end

      // b handshake and its report
      if (bvalid && bready) begin
        b_sent.push_back(b_pending.pop_front());
      end else if (wr_rsp_valid && b_sent.size() == 0) begin
        fail("write response without b");
      end
      if (wr_rsp_valid) begin
        bbeat_t b;
        if (b_sent.size() == 0) fail("write response without b");
        b = b_sent.pop_front();
        if (wr_rsp.trk != b.trk || wr_rsp.kind != b.kind || wr_rsp.resp != b.resp)
          fail("write response differs from b in issue order");
        writes_done++;
      end

      // error records
      if (err_valid && err_ready) begin
        if (err.src != ESRC_SLICE || err.unit != 2'(SLICE) || err.fatal || err.id != '0)
          fail("error record source fields wrong");
        got_err[err_key(err.code, err.addr)]++;
      end

      // end of test
      if (reads_issued >= num_reads && reads_done == reads_issued && writes_done == num_writes &&
          idle && !err_valid && !hold_snp)
        break;

      // rate window: both channels offered every cycle with an always-ready slave
      if (min_rate_pct != 0 && cyc == 2000) begin
        if (ar_count * 100 < min_rate_pct * 1900 || aw_count * 100 < min_rate_pct * 1900)
          fail($sformatf(
               "issue rate below target: %0d reads, %0d writes in 1900 cycles", ar_count, aw_count
               ));
        $display("issue rate over 1900 cycles: %0d reads, %0d writes", ar_count, aw_count);
      end
      if (cyc == 100) begin
        ar_count = 0;
        aw_count = 0;
      end

      // next snoop, most of them with a speculative read, offered while the master has room
      if (!hold_snp && reads_issued < num_reads && spec_room && chance(spec_pct)) begin
        int t;
        t = urand(NUM_RD_TRK);
        for (int k = 0; k < NUM_RD_TRK; k++) begin
          if (!rd_out[(t+k)%NUM_RD_TRK] && !(hold_rd && 32'(rd.trk) == (t + k) % NUM_RD_TRK)) begin
            osnp.kind    <= SNP_SR;
            osnp.addr    <= line_pool[urand(LINES)];
            snp_trk = trk_idx_t'((t + k) % NUM_RD_TRK);
            osnp.tag.trk <= snp_trk;
            osnp.tag.gen <= GEN_W'($urandom);
            osnp_spec    <= chance(80);
            hold_snp = 1'b1;
            break;
          end
        end
      end
      osnp_valid <= hold_snp;
      osnp_ready <= chance(osnp_ready_pct);

      // next read request
      if (!hold_rd && reads_issued < num_reads && chance(rd_pct)) begin
        int t;
        t = urand(NUM_TRK);
        for (int k = 0; k < NUM_TRK; k++) begin
          if (!rd_out[(t+k)%NUM_TRK] && !(hold_snp && snp_trk == trk_idx_t'((t + k) % NUM_TRK))) begin
            rd.trk  <= trk_idx_t'((t + k) % NUM_TRK);
            rd.addr <= line_pool[urand(LINES)];
            hold_rd = 1'b1;
            break;
          end
        end
      end
      rd_valid <= hold_rd;

      // next write request
      if (!hold_wr && writes_issued < num_writes && chance(wr_pct)) begin
        mwr_req_t n;
        n.trk    = trk_idx_t'(urand(NUM_TRK));
        n.kind   = chance(30) ? MWR_REFRESH : MWR_WRITEBACK;
        n.urgent = chance(urgent_pct);
        n.addr   = line_pool[urand(LINES)];
        n.data   = rand_data();
        n.poison = chance(30) ? rand_mask() : '0;
        n.strb   = (n.kind == MWR_REFRESH || chance(30)) ? '1 : rand_mask();
        wr <= n;
        hold_wr = 1'b1;
      end
      wr_valid <= hold_wr;

      // slave channels
      arready <= chance(arready_pct);
      awready <= chance(awready_pct);
      wready  <= chance(wready_pct);

      if (!(rvalid && !rready)) begin
        int pick;
        pick = -1;
        for (int i = 0; i < r_pending.size(); i++) begin
          if (r_pending[i].due <= cyc + 1 && (pick < 0 || chance(30))) pick = i;
        end
        rvalid <= (pick >= 0);
        if (pick >= 0) begin
          rid   <= r_pending[pick].trk;
          rresp <= 2'(r_pending[pick].resp);
          rdata <= r_pending[pick].data;
          ruser <= r_pending[pick].poison;
          rlast <= 1'b1;
          r_pending.delete(pick);
        end
      end

      if (!(bvalid && !bready)) begin
        bvalid <= b_pending.size() != 0 && b_pending[0].due <= cyc + 1;
        if (b_pending.size() != 0) bresp <= 2'(b_pending[0].resp);
        bid <= '0;
      end
      err_ready <= (reads_issued >= num_reads && reads_done == reads_issued &&
                    writes_done == num_writes) ? 1'b1 : chance(
        err_ready_pct
      );
    end

    if (got_err != exp_err) begin
      foreach (exp_err[k])
      if (!got_err.exists(k) || got_err[k] != exp_err[k]) $display("missing %s", k);
      foreach (got_err[k])
      if (!exp_err.exists(k) || got_err[k] != exp_err[k]) $display("extra %s", k);
      fail("error records differ from the injected errors");
    end
    if (r_pending.size() != 0 || b_pending.size() != 0 || wq_normal.size() != 0 || wq_urgent.size() != 0
        || hs_expect.size() != 0 || aw_order.size() != 0 || w_order.size() != 0)
      fail("transactions left over");
    begin
      int records;
      records = 0;
      foreach (exp_err[k]) records += exp_err[k];
      $display("reads %0d (%0d speculative) writes %0d error records %0d", reads_done, spec_reads,
               writes_done, records);
      if (spec_pct > 0 && spec_timed == 0) fail("no speculative read was issued");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
