  // read lines of one slice whose memory data and snoop data arrive in the same cycles

  localparam int RBUF_LINES = 128;

  typedef struct {
    string name;
    int    snoop_latency;
    int    snoop_jitter;
    int    memory_latency;
    int    memory_jitter;
  } rbuf_trips_t;

  longint     rbuf_line[RBUF_LINES];
  bit         rbuf_held[RBUF_LINES];
  bit [511:0] rbuf_expect[RBUF_LINES];
  bit [511:0] rbuf_memory[RBUF_LINES];
  int         rbuf_order[NPORT][256][$];
  bit         rbuf_on = 1'b0;
  string      rbuf_name;
  longint     rbuf_t0;
  int         rbuf_returned;
  int         rbuf_wrong;

  // slice 0 as seen on its fabric and memory channels, by tracker index (tag bits 7:0 and ARID)
  longint     rbuf_sr_count;
  longint     rbuf_sr_first;
  longint     rbuf_sr_last;
  longint     rbuf_sr_gap;
  longint     rbuf_ar_first;
  longint     rbuf_ar_last;
  longint     rbuf_ar_gap;
  longint     rbuf_mem_ar_count;
  longint     rbuf_mem_ar_first;
  longint     rbuf_mem_ar_last;
  longint     rbuf_mem_ar_gap;
  longint     rbuf_mem_r_count;
  longint     rbuf_sdata_count;
  longint     rbuf_both;
  longint     rbuf_both_early;
  longint     rbuf_early;
  longint     rbuf_snoop_min;
  longint     rbuf_snoop_max;
  longint     rbuf_memory_min;
  longint     rbuf_memory_max;
  bit         rbuf_sr_open[256];
  longint     rbuf_sr_time[256];
  longint     rbuf_mem_ar_time[256];

  always @(posedge clk) begin
    if (rst_n && rbuf_on) begin
      automatic bit memory_early = 1'b0;

      // port reads
      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) begin
          if (rbuf_ar_first < 0) rbuf_ar_first = cycle;
          if (rbuf_ar_last >= 0 && cycle - rbuf_ar_last > rbuf_ar_gap) rbuf_ar_gap = cycle - rbuf_ar_last;
          rbuf_ar_last = cycle;
        end
        if (s_rvalid[p] && s_rready[p]) begin
          automatic int id = int'(s_rid[p]);
          automatic int i;
          if (rbuf_order[p][id].size() == 0)
            fail($sformatf("port %0d: R with ID %0d and no read of the test outstanding", p, id));
          i = rbuf_order[p][id].pop_front();
          if (s_rresp[p] != 2'd0 || !s_rlast[p] || s_ruser[p] || s_rdata[p] != rbuf_expect[i]) begin
            automatic string answer = "MISS";
            automatic string seen = "of neither line";
            if (rbuf_held[i]) answer = "MODIFIED";
            if (s_rdata[p] == rbuf_expect[i]) seen = "as expected";
            else if (s_rdata[p] == rbuf_memory[i]) seen = "of the memory line";
            if (rbuf_wrong < 16)
              $display("%0d: port %0d ID %0d read of L%0d (line %h, %s) returned RRESP %0d RLAST %0d RUSER %0d and data %s (expected %h..., seen %h...)",
                       cycle, p, id, i, rbuf_line[i], answer, s_rresp[p], s_rlast[p], s_ruser[p],
                       seen, rbuf_expect[i][63:0], s_rdata[p][63:0]);
            rbuf_wrong++;
          end
          rbuf_returned++;
        end
      end

      // slice 0 snoops
      if (osnp_valid[0] && osnp_ready[0]) begin
        automatic int t = int'(osnp_tag[0][7:0]);
        if (osnp_type[0] != 2'd0) fail($sformatf("slice 0 issued snoop type %0d, only SR expected", osnp_type[0]));
        if (rbuf_sr_first < 0) rbuf_sr_first = cycle;
        if (rbuf_sr_last >= 0 && cycle - rbuf_sr_last > rbuf_sr_gap) rbuf_sr_gap = cycle - rbuf_sr_last;
        rbuf_sr_last = cycle;
        rbuf_sr_count++;
        rbuf_sr_open[t] = 1'b1;
        rbuf_sr_time[t] = cycle;
      end
      if (cresp_valid[0]) begin
        automatic int t = int'(cresp_tag[0][7:0]);
        if (rbuf_sr_open[t]) begin
          if (rbuf_snoop_min < 0 || cycle - rbuf_sr_time[t] < rbuf_snoop_min)
            rbuf_snoop_min = cycle - rbuf_sr_time[t];
          if (cycle - rbuf_sr_time[t] > rbuf_snoop_max) rbuf_snoop_max = cycle - rbuf_sr_time[t];
        end
        rbuf_sr_open[t] = 1'b0;
      end
      if (sdata_valid[0]) rbuf_sdata_count++;

      // slice 0 memory reads
      if (m_arvalid[0] && m_arready[0]) begin
        if (rbuf_mem_ar_first < 0) rbuf_mem_ar_first = cycle;
        if (rbuf_mem_ar_last >= 0 && cycle - rbuf_mem_ar_last > rbuf_mem_ar_gap)
          rbuf_mem_ar_gap = cycle - rbuf_mem_ar_last;
        rbuf_mem_ar_last = cycle;
        rbuf_mem_ar_count++;
        rbuf_mem_ar_time[int'(m_arid[0])] = cycle;
      end
      if (m_rvalid[0] && m_rready[0]) begin
        automatic longint trip = cycle - rbuf_mem_ar_time[int'(m_rid[0])];
        rbuf_mem_r_count++;
        if (rbuf_memory_min < 0 || trip < rbuf_memory_min) rbuf_memory_min = trip;
        if (trip > rbuf_memory_max) rbuf_memory_max = trip;
        // the read's own SR is answered in this cycle at the earliest
        memory_early = rbuf_sr_open[int'(m_rid[0])] ||
                       (cresp_valid[0] && int'(cresp_tag[0][7:0]) == int'(m_rid[0]));
        if (memory_early) rbuf_early++;
        if (sdata_valid[0]) rbuf_both++;
        if (sdata_valid[0] && memory_early) rbuf_both_early++;
      end
    end
  end

  // printed at the end of the run, or by a failing check before it
  function automatic void rbuf_report();
    $display("%0d: %s", cycle, rbuf_name);
    $display("snoop trip %0d to %0d cycles, memory trip %0d to %0d cycles", rbuf_snoop_min,
             rbuf_snoop_max, rbuf_memory_min, rbuf_memory_max);
    $display("port AR handshakes in cycles %0d to %0d (longest gap %0d), slice 0 SR handshakes %0d in cycles %0d to %0d (longest gap %0d), memory AR handshakes %0d in cycles %0d to %0d (longest gap %0d)",
             rbuf_ar_first - rbuf_t0, rbuf_ar_last - rbuf_t0, rbuf_ar_gap, rbuf_sr_count,
             rbuf_sr_first - rbuf_t0, rbuf_sr_last - rbuf_t0, rbuf_sr_gap, rbuf_mem_ar_count,
             rbuf_mem_ar_first - rbuf_t0, rbuf_mem_ar_last - rbuf_t0, rbuf_mem_ar_gap);
    $display("snoop data beats %0d, memory R beats %0d, of them ahead of their SR's answer %0d",
             rbuf_sdata_count, rbuf_mem_r_count, rbuf_early);
    $display("cycles with a memory R beat and a snoop data beat %0d, of them with the memory beat ahead of its SR's answer %0d",
             rbuf_both, rbuf_both_early);
    $display("reads returned %0d of %0d, wrong %0d", rbuf_returned, RBUF_LINES, rbuf_wrong);
  endfunction

  // window n back to its reset state
  task automatic clear_window(int n);
    reg_write(m_reg("WIN_CTRL", n), 0);
    reg_write(m_reg("WIN_BASE_LO", n), 0);
    reg_write(m_reg("WIN_BASE_HI", n), 0);
    reg_write(m_reg("WIN_LIMIT_LO", n), 0);
    reg_write(m_reg("WIN_LIMIT_HI", n), 0);
    m_set_window(n, 0, 0, 0, 0, 0);
  endtask

  // Lines L0 to L127 of slice 0, every Li with i mod 4 != 3 held MODIFIED by an agent. The ports
  // present the reads in turn, Li in cycle i, so that slice 0 takes one line and issues one SR
  // with its speculative read per cycle. Every SR is answered a fixed time after its handshake,
  // MODIFIED with the line in the same cycle, and memory answers each read after its own trip
  task automatic t_rbuf(rbuf_trips_t trips);
    longint t0;
    longint t_end;
    longint snoops[3];
    longint answers[3];
    longint memory_reads;
    int held = 0;

    // one coherent window, the rest as after reset
    drain();
    for (int n = 1; n < 4; n++) clear_window(n);
    undrain();
    set_timeout(512);
    reg_write(m_reg("CTRL", 0), 1);

    u_fabric.snp_latency = trips.snoop_latency;
    u_fabric.snp_jitter = trips.snoop_jitter;
    u_fabric.sdata_delay_max = 0;
    u_fabric.osnp_stall = 0;
    mem_pressure(0, 0, 0, trips.memory_jitter);
    g_slice[0].u_mem.rd_latency = trips.memory_latency;
    port_pressure(0, 0, 0, 0, 0);

    // agents take the held lines, the others stay missing everywhere
    for (int i = 0; i < RBUF_LINES; i++) begin
      rbuf_line[i] = slice_line(coh_line(4096), 0, i);
      rbuf_held[i] = i % 4 != 3;
      m_line_value(rbuf_line[i], rbuf_memory[i]);
      if (rbuf_held[i]) begin
        u_fabric.agent_op(i % NAGENT, rbuf_line[i], OP_STORE);
        held++;
      end
      m_line_value(rbuf_line[i], rbuf_expect[i]);
      if (rbuf_held[i] && (m_mem_current(rbuf_line[i]) || rbuf_expect[i] == rbuf_memory[i]))
        fail($sformatf("setup: held line %h still equals the memory line", rbuf_line[i]));
      if (!rbuf_held[i] && (!m_mem_current(rbuf_line[i]) || rbuf_expect[i] != rbuf_memory[i]))
        fail($sformatf("setup: missing line %h differs from the memory line", rbuf_line[i]));
    end
    repeat (50) @(posedge clk);
    if (!ports_idle()) fail("setup: traffic still outstanding before the reads");

    snoops = u_fabric.osnp_count;
    answers = u_fabric.cresp_count;
    memory_reads = g_slice[0].u_mem.reads;
    rbuf_returned = 0;
    rbuf_wrong = 0;
    rbuf_sr_count = 0;
    rbuf_mem_ar_count = 0;
    rbuf_mem_r_count = 0;
    rbuf_sdata_count = 0;
    rbuf_both = 0;
    rbuf_both_early = 0;
    rbuf_early = 0;
    rbuf_sr_first = -1;
    rbuf_sr_last = -1;
    rbuf_sr_gap = 0;
    rbuf_ar_first = -1;
    rbuf_ar_last = -1;
    rbuf_ar_gap = 0;
    rbuf_mem_ar_first = -1;
    rbuf_mem_ar_last = -1;
    rbuf_mem_ar_gap = 0;
    rbuf_snoop_min = -1;
    rbuf_snoop_max = 0;
    rbuf_memory_min = -1;
    rbuf_memory_max = 0;
    for (int t = 0; t < 256; t++) rbuf_sr_open[t] = 1'b0;
    rbuf_on = 1'b1;

    // one single-line read per cycle, the ports in turn
    t0 = cycle;
    rbuf_t0 = t0;
    rbuf_name = trips.name;
    $display("%0d: %0d held lines set up, reads start", t0, held);
    for (int i = 0; i < RBUF_LINES; i++) begin
      automatic int p = i % NPORT;
      automatic int id = $urandom % 256;
      rbuf_order[p][id].push_back(i);
      dev(p, mkreq(0, id, rbuf_line[i] * 64, 0, 6, 1));
      @(posedge clk);
    end

    // every read returns, or the request watchdog ends the run
    t_end = t0 + 1000;
    while (rbuf_returned < RBUF_LINES || !ports_idle()) begin
      @(posedge clk);
      if (cycle == t_end)
        $display("%0d: %0d of %0d reads returned, %0d of them wrong, %0d cycles after the first was queued",
                 cycle, rbuf_returned, RBUF_LINES, rbuf_wrong, cycle - t0);
    end
    repeat (20) @(posedge clk);
    rbuf_on = 1'b0;

    for (int k = 0; k < 3; k++) begin
      snoops[k] = u_fabric.osnp_count[k] - snoops[k];
      answers[k] = u_fabric.cresp_count[k] - answers[k];
    end
    memory_reads = g_slice[0].u_mem.reads - memory_reads;
    rbuf_report();
    $display("answers: %0d MISS, %0d CLEAN, %0d MODIFIED", answers[CRESP_MISS],
             answers[CRESP_CLEAN], answers[CRESP_MODIFIED]);

    if (rbuf_returned != RBUF_LINES || rbuf_wrong != 0)
      fail($sformatf("%0d of %0d reads returned, %0d of them wrong", rbuf_returned, RBUF_LINES,
                     rbuf_wrong));
    if (snoops[SNP_SR] != RBUF_LINES || snoops[SNP_SRI] + snoops[SNP_SI] != 0)
      fail($sformatf("expected %0d SRs and nothing else, seen %0d SR, %0d SRI, %0d SI", RBUF_LINES,
                     snoops[SNP_SR], snoops[SNP_SRI], snoops[SNP_SI]));
    if (answers[CRESP_MODIFIED] != held || answers[CRESP_MISS] != RBUF_LINES - held ||
        answers[CRESP_CLEAN] != 0)
      fail($sformatf("expected %0d MODIFIED and %0d MISS answers", held, RBUF_LINES - held));
    if (memory_reads != RBUF_LINES || rbuf_mem_r_count != RBUF_LINES)
      fail($sformatf("expected %0d speculative memory reads and R beats, seen %0d and %0d",
                     RBUF_LINES, memory_reads, rbuf_mem_r_count));
    if (rbuf_both_early == 0)
      fail("stimulus: no memory R beat ahead of its SR's answer met a snoop data beat");
    for (int i = 0; i < RBUF_LINES; i++)
      if (rbuf_held[i] && (m_line_writes(rbuf_line[i]) != 1 || !m_mem_current(rbuf_line[i])))
        fail($sformatf("line %h: memory written %0d times and %s the CPU line, expected one refresh",
                       rbuf_line[i], m_line_writes(rbuf_line[i]),
                       m_mem_current(rbuf_line[i]) ? "holds" : "does not hold"));
    pass();
  endtask

  task automatic t_rbuf_memory_snoop_long();
    t_rbuf('{"snoop answers 200 cycles, memory 150 to 170 cycles", 200, 0, 150, 21});
  endtask

  task automatic t_rbuf_memory_snoop_short();
    t_rbuf('{"snoop answers and memory 38 to 42 cycles", 38, 5, 38, 5});
  endtask
