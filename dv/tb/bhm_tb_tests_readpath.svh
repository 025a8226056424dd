  // read return path under load

  // outstanding read bursts of every port and ID in AR order, as the R monitor follows them
  typedef struct {
    longint addr;
    int     len;
    int     size;
    int     burst;
    int     beat;
  } rp_burst_t;

  rp_burst_t rp_out[NPORT][256][$];
  // ID whose burst stopped inside a line at the last beat of the port, -1 at a line boundary
  int        rp_open_id[NPORT];
  longint    rp_interleaved;
  longint    rp_beats[NPORT];
  longint    rp_held[NPORT];
  longint    rp_poisoned;
  longint    rp_error_beats;
  int        rp_max_per_id;
  int        rp_max_per_port;
  int        rp_count[NPORT];

  initial for (int p = 0; p < NPORT; p++) rp_open_id[p] = -1;

  // R beats of another ID may follow only at a line boundary of the burst they interrupt
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        for (int id = 0; id < 256; id++) rp_out[p][id].delete();
        rp_open_id[p] = -1;
        rp_count[p] = 0;
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) begin
          automatic rp_burst_t b;
          b.addr = longint'(s_araddr[p]);
          b.len = int'(s_arlen[p]);
          b.size = int'(s_arsize[p]);
          b.burst = int'(s_arburst[p]);
          b.beat = 0;
          rp_out[p][s_arid[p]].push_back(b);
          rp_count[p]++;
          if (rp_out[p][s_arid[p]].size() > rp_max_per_id) rp_max_per_id = rp_out[p][s_arid[p]].size();
          if (rp_count[p] > rp_max_per_port) rp_max_per_port = rp_count[p];
        end
        if (s_rvalid[p] && !s_rready[p]) rp_held[p]++;
        if (s_rvalid[p] && s_rready[p] && rp_out[p][s_rid[p]].size() > 0) begin
          automatic int id = int'(s_rid[p]);
          automatic rp_burst_t b = rp_out[p][id][0];
          automatic longint line = beat_address(b.addr, b.size, b.len, b.burst, b.beat) >> 6;
          if (rp_open_id[p] >= 0 && rp_open_id[p] != id) begin
            rp_interleaved++;
            $display("%0d port %0d: R beat of ID %0d inside a line of the burst of ID %0d", cycle, p,
                     id, rp_open_id[p]);
          end
          rp_beats[p]++;
          if (s_ruser[p] != 0) rp_poisoned++;
          if (s_rresp[p] != 0) rp_error_beats++;
          if (b.beat == b.len) begin
            void'(rp_out[p][id].pop_front());
            rp_count[p]--;
            rp_open_id[p] = -1;
          end else begin
            rp_out[p][id][0].beat++;
            rp_open_id[p] = (beat_address(b.addr, b.size, b.len, b.burst, b.beat + 1) >> 6) == line ?
                            id : -1;
          end
        end
      end
    end
  end

  function automatic void rp_rready(int stall, int hold_max);
    g_port[0].u_master.r_stall = stall; g_port[0].u_master.r_hold_max = hold_max;
    g_port[1].u_master.r_stall = stall; g_port[1].u_master.r_hold_max = hold_max;
    g_port[2].u_master.r_stall = stall; g_port[2].u_master.r_hold_max = hold_max;
    g_port[3].u_master.r_stall = stall; g_port[3].u_master.r_hold_max = hold_max;
  endfunction

  function automatic void rp_mem_errors(int every);
    g_slice[0].u_mem.rd_err_every = every;
    g_slice[1].u_mem.rd_err_every = every + 1;
    g_slice[2].u_mem.rd_err_every = every + 2;
    g_slice[3].u_mem.rd_err_every = every + 3;
    g_slice[1].u_mem.err_code = 3;
    g_slice[3].u_mem.err_code = 3;
  endfunction

  localparam int RP_LINES = 128;

  function automatic longint rp_line(int k);
    return coh_line(24576 + k);
  endfunction

  // one read of 1 to 4 lines: INCR aligned or not, WRAP of a 2 or 4-line container from any of its
  // lines, or narrow WRAP and INCR inside and across lines
  function automatic req_t rp_read(int id);
    int shape = $urandom % 100;
    int base = $urandom % RP_LINES;
    req_t r = mkreq(0, id, rp_line(base) * 64, 0, 6, 1, user_of($urandom % 65536, 0, 0, 0, 0));
    if (shape < 35) begin
      r.len = $urandom % 4;
      r.addr = rp_line(base & ~3) * 64;
    end else if (shape < 50) begin
      r.len = $urandom % 3;
      r.addr = rp_line(base & ~3) * 64 + $urandom % 64;
    end else if (shape < 80) begin
      r.burst = 2;
      r.len = $urandom % 2 ? 3 : 1;
      r.addr = rp_line(base & ~r.len) * 64 + 64 * ($urandom % (r.len + 1));
    end else if (shape < 90) begin
      r.burst = 2;
      r.size = 3 + $urandom % 3;
      r.len = (64 >> r.size) - 1;
      r.addr = rp_line(base) * 64 + (($urandom % 64) & ~((1 << r.size) - 1));
    end else begin
      r.size = 2 + $urandom % 4;
      r.len = $urandom % (128 >> r.size);
      r.addr = rp_line(base & ~3) * 64 + ($urandom % 64);
    end
    return r;
  endfunction

  // a write of the same lines: full or partial, poisoned at the given percentage
  function automatic req_t rp_write(int id, int poison_pct);
    int base = $urandom % RP_LINES;
    req_t r = mkreq(1, id, rp_line(base & ~3) * 64, $urandom % 4, 6, 1,
                    user_of($urandom % 65536, 0, 0, 0, $urandom % 100 < poison_pct), $urandom % 2);
    if ($urandom % 4 == 0) begin
      r.burst = 2;
      r.len = 3;
      r.addr = rp_line(base & ~3) * 64 + 64 * ($urandom % 4);
    end
    return r;
  endfunction

  // Four ports keep reads of 1 to 4 lines queued on eight IDs over 128 lines that the other ports
  // write and the agents load and store, while RREADY drops for runs of cycles, memory reads fail
  // and lines carry poison. The reference model checks every beat, the monitor above the place of
  // every change of ID.
  task automatic t_readpath();
    int per_port = 300;
    int mode_sel = 0;
    int write_pct = 20;
    int poison_pct = 10;
    int rd_err = 11;
    int hold = 24;
    int issued[NPORT];
    bit fatal = $test$plusargs("fatal");
    longint t0 = cycle;
    void'($value$plusargs("requests=%d", per_port));
    void'($value$plusargs("modes=%d", mode_sel));
    void'($value$plusargs("writes=%d", write_pct));
    void'($value$plusargs("poison_writes=%d", poison_pct));
    void'($value$plusargs("rd_err=%d", rd_err));
    void'($value$plusargs("rready_hold=%d", hold));
    if (mode_sel == 0) set_modes(0, 0, 0, 0);
    else if (mode_sel == 1) set_modes(1, 1, 0, 2);
    else set_modes(2, 2, 1, 2);
    set_policy(fatal);
    $display("read path: %0d requests per port, %0d %% writes (%0d %% of them poisoned), modes %0d, one memory read in %0d to %0d fails, RREADY low for runs of 1 to %0d cycles, %s poison policy",
             per_port, write_pct, poison_pct, mode_sel, rd_err, rd_err + 3, hold,
             fatal ? "fatal" : "forward");

    port_pressure(10, 10, 0, 10, 0);
    rp_rready(6, hold);
    mem_pressure(10, 10, 10, 40);
    rp_mem_errors(rd_err);
    u_fabric.snp_jitter = 20;
    u_fabric.sdata_delay_max = 3;
    for (int i = 0; i < RP_LINES; i++) u_fabric.pool.push_back(rp_line(i));
    u_fabric.agent_think = 40;
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    u_fabric.inject_every_kind();

    fork
      while (!log_stop) begin
        bit found;
        log_pop(found);
        if (!found) repeat (64) @(posedge clk);
      end
    join_none

    // each port keeps a few requests queued ahead of its address channels
    for (int p = 0; p < NPORT; p++) issued[p] = 0;
    while (issued[0] < per_port || issued[1] < per_port || issued[2] < per_port ||
           issued[3] < per_port) begin
      for (int p = 0; p < NPORT; p++)
        if (issued[p] < per_port && queued(p) < 4) begin
          automatic int id = $urandom % 8;
          dev(p, $urandom % 100 < write_pct ? rp_write(id, poison_pct) : rp_read(id));
          issued[p]++;
        end
      @(posedge clk);
    end
    wait_quiet(150000);
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    repeat (200) @(posedge clk);
    for (int i = 0; i < RP_LINES; i++) u_fabric.agent_op(i % 8, rp_line(i), OP_LOAD);

    log_stop = 1'b1;
    repeat (100) @(posedge clk);
    log_final();

    $display("read path: %0d cycles, R beats by port %0d %0d %0d %0d, held by RREADY %0d %0d %0d %0d cycles",
             cycle - t0, rp_beats[0], rp_beats[1], rp_beats[2], rp_beats[3], rp_held[0], rp_held[1],
             rp_held[2], rp_held[3]);
    $display("  most read bursts outstanding on one ID %0d, on one port %0d", rp_max_per_id,
             rp_max_per_port);
    $display("  beats with RUSER %0d, with an error code %0d, memory read errors %0d, RPOISON records %0d",
             rp_poisoned, rp_error_beats, uc4_mem_errors(MEM_READ), m_records_expected(CODE_RPOISON));
    $display("  R beats of another ID inside a line %0d", rp_interleaved);
    u_fabric.report();

    if (rp_interleaved > 0)
      fail($sformatf("%0d R beats interleaved inside a line of another ID's burst", rp_interleaved));
    // the stimulus must have reached what the test is for
    for (int p = 0; p < NPORT; p++)
      if (rp_held[p] == 0) fail($sformatf("port %0d never held an R beat with RREADY low", p));
    if (rp_max_per_id < 4) fail("never four read bursts outstanding on one ID");
    if (uc4_mem_errors(MEM_READ) == 0 || rp_error_beats == 0) fail("no memory read error reached R");
    if (!fatal && rp_poisoned == 0) fail("no poisoned beat was returned");
    if (m_records_expected(CODE_RPOISON) == 0) fail("no poisoned read was logged");
    pass();
  endtask
