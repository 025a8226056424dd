  // test control, included in the testbench top

  int ctrl_value = 1;

  `include "bhm_tb_contention.svh"

  // with +expect_fault the test passes only when the checks report the planted fault
  bit expect_fault = $test$plusargs("expect_fault");
  bit inbound_shown;

  // printed by a failing test as well, so that tests with the inbound check off give their figure
  function automatic void show_inbound();
    if (inbound_shown) return;
    inbound_shown = 1'b1;
    $display("inbound snoops %0d, answered after more than %0d cycles %0d, longest answer %0d cycles (allowance %0d), over the allowance %0d, allowance extended by a quarantine %0d",
             u_fabric.isnp_count, u_fabric.isnp_limit, u_fabric.isnp_late, u_fabric.isnp_max,
             u_fabric.isnp_max_allow, u_fabric.isnp_over, u_fabric.isnp_quarantined);
    $display("inbound answers with an outbound snoop of their line sent while they were open %0d, sent before that snoop was answered %0d",
             u_fabric.order_checked, u_fabric.order_violations);
  endfunction

  task automatic fail(string why);
    if (!failed && expect_fault) begin
      failed = 1'b1;
      $display("planted fault detected: %s (cycle %0d)", why, cycle);
      $display("TEST PASSED");
      $finish;
    end
    if (!failed) begin
      failed = 1'b1;
      m_final();
      show_inbound();
      if (cb_on) cb_report();
      if (rbuf_on) rbuf_report();
      $display("TEST FAILED: %s (cycle %0d)", why, cycle);
      $fatal(1, "%s", why);
    end
  endtask

  always @(negedge clk) begin
    if (m_errors() > 0) fail("reference model or protocol check failed, see MODEL ERROR above");
    if (cycle > max_cycles) fail($sformatf("cycle watchdog at %0d cycles", max_cycles));
    if (!cb_on && cycle % 256 == 0 && rst_n && m_overdue(req_limit) > 0) begin
      cb_show_overdue(req_limit);
      fail($sformatf("request watchdog: a request has waited more than %0d cycles", req_limit));
    end
  end

  // requests and figures of one port

  function automatic req_t mkreq(bit write, int id, longint addr, int len, int size, int burst,
                                 int user = 0, bit partial = 0, bit lock = 0);
    req_t r;
    r.write = write;
    r.id = id;
    r.addr = addr;
    r.len = len;
    r.size = size;
    r.burst = burst;
    r.user = user;
    r.partial = partial;
    r.lock = lock;
    r.bad_last = 1'b0;
    return r;
  endfunction

  function automatic void dev(int p, req_t r);
    case (p)
      0: g_port[0].u_master.push(r);
      1: g_port[1].u_master.push(r);
      2: g_port[2].u_master.push(r);
      default: g_port[3].u_master.push(r);
    endcase
  endfunction

  function automatic void dev_strobed(int p, req_t r, bit [63:0] strb[$]);
    case (p)
      0: g_port[0].u_master.push_strobed(r, strb);
      1: g_port[1].u_master.push_strobed(r, strb);
      2: g_port[2].u_master.push_strobed(r, strb);
      default: g_port[3].u_master.push_strobed(r, strb);
    endcase
  endfunction

  function automatic bit ports_idle();
    return g_port[0].u_master.idle() && g_port[1].u_master.idle() &&
           g_port[2].u_master.idle() && g_port[3].u_master.idle() && m_outstanding() == 0;
  endfunction

  function automatic int queued(int p);
    case (p)
      0: return g_port[0].u_master.aw_q.size() + g_port[0].u_master.ar_q.size();
      1: return g_port[1].u_master.aw_q.size() + g_port[1].u_master.ar_q.size();
      2: return g_port[2].u_master.aw_q.size() + g_port[2].u_master.ar_q.size();
      default: return g_port[3].u_master.aw_q.size() + g_port[3].u_master.ar_q.size();
    endcase
  endfunction

  function automatic longint w_lines(int p);
    case (p)
      0: return g_port[0].u_master.w_lines;
      1: return g_port[1].u_master.w_lines;
      2: return g_port[2].u_master.w_lines;
      default: return g_port[3].u_master.w_lines;
    endcase
  endfunction

  function automatic longint b_done(int p);
    case (p)
      0: return g_port[0].u_master.b_count;
      1: return g_port[1].u_master.b_count;
      2: return g_port[2].u_master.b_count;
      default: return g_port[3].u_master.b_count;
    endcase
  endfunction

  function automatic longint rd_lat_last(int p);
    case (p)
      0: return g_port[0].u_master.rd_lat_last;
      1: return g_port[1].u_master.rd_lat_last;
      2: return g_port[2].u_master.rd_lat_last;
      default: return g_port[3].u_master.rd_lat_last;
    endcase
  endfunction

  function automatic longint ar_cycle(int p);
    case (p)
      0: return g_port[0].u_master.last_ar_cycle;
      1: return g_port[1].u_master.last_ar_cycle;
      2: return g_port[2].u_master.last_ar_cycle;
      default: return g_port[3].u_master.last_ar_cycle;
    endcase
  endfunction

  function automatic longint rd_lat_max(int p);
    case (p)
      0: return g_port[0].u_master.rd_lat_max;
      1: return g_port[1].u_master.rd_lat_max;
      2: return g_port[2].u_master.rd_lat_max;
      default: return g_port[3].u_master.rd_lat_max;
    endcase
  endfunction

  function automatic void port_pressure(int aw_gap, int w_gap, int ar_gap, int b_stall, int r_stall);
    for (int p = 0; p < NPORT; p++) begin
      case (p)
        0: begin
          g_port[0].u_master.aw_gap = aw_gap; g_port[0].u_master.w_gap = w_gap;
          g_port[0].u_master.ar_gap = ar_gap; g_port[0].u_master.b_stall = b_stall;
          g_port[0].u_master.r_stall = r_stall;
        end
        1: begin
          g_port[1].u_master.aw_gap = aw_gap; g_port[1].u_master.w_gap = w_gap;
          g_port[1].u_master.ar_gap = ar_gap; g_port[1].u_master.b_stall = b_stall;
          g_port[1].u_master.r_stall = r_stall;
        end
        2: begin
          g_port[2].u_master.aw_gap = aw_gap; g_port[2].u_master.w_gap = w_gap;
          g_port[2].u_master.ar_gap = ar_gap; g_port[2].u_master.b_stall = b_stall;
          g_port[2].u_master.r_stall = r_stall;
        end
        default: begin
          g_port[3].u_master.aw_gap = aw_gap; g_port[3].u_master.w_gap = w_gap;
          g_port[3].u_master.ar_gap = ar_gap; g_port[3].u_master.b_stall = b_stall;
          g_port[3].u_master.r_stall = r_stall;
        end
      endcase
    end
  endfunction

  function automatic void mem_pressure(int aw_stall, int w_stall, int ar_stall, int rd_jitter);
    g_slice[0].u_mem.aw_stall = aw_stall; g_slice[0].u_mem.w_stall = w_stall;
    g_slice[0].u_mem.ar_stall = ar_stall; g_slice[0].u_mem.rd_jitter = rd_jitter;
    g_slice[1].u_mem.aw_stall = aw_stall; g_slice[1].u_mem.w_stall = w_stall;
    g_slice[1].u_mem.ar_stall = ar_stall; g_slice[1].u_mem.rd_jitter = rd_jitter;
    g_slice[2].u_mem.aw_stall = aw_stall; g_slice[2].u_mem.w_stall = w_stall;
    g_slice[2].u_mem.ar_stall = ar_stall; g_slice[2].u_mem.rd_jitter = rd_jitter;
    g_slice[3].u_mem.aw_stall = aw_stall; g_slice[3].u_mem.w_stall = w_stall;
    g_slice[3].u_mem.ar_stall = ar_stall; g_slice[3].u_mem.rd_jitter = rd_jitter;
  endfunction

  function automatic void mem_hold(int s, bit hold, longint line);
    case (s)
      0: begin g_slice[0].u_mem.hold_w = hold; g_slice[0].u_mem.hold_line = line; end
      1: begin g_slice[1].u_mem.hold_w = hold; g_slice[1].u_mem.hold_line = line; end
      2: begin g_slice[2].u_mem.hold_w = hold; g_slice[2].u_mem.hold_line = line; end
      default: begin g_slice[3].u_mem.hold_w = hold; g_slice[3].u_mem.hold_line = line; end
    endcase
  endfunction

  // registers

  task automatic reg_write(int addr, int data);
    bit err;
    u_apb.write(addr, data, err);
    if (err) fail($sformatf("APB write of %h to %h got PSLVERR", data, addr));
  endtask

  task automatic reg_read(int addr, output int data);
    bit err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("APB read of %h got PSLVERR", addr));
  endtask

  task automatic set_window(int n, int kind, bit ns_honour, longint base, longint limit);
    reg_write(m_reg("WIN_BASE_LO", n), int'(base >> 12));
    reg_write(m_reg("WIN_BASE_HI", n), int'(base >> 44));
    reg_write(m_reg("WIN_LIMIT_LO", n), int'(limit >> 12));
    reg_write(m_reg("WIN_LIMIT_HI", n), int'(limit >> 44));
    reg_write(m_reg("WIN_CTRL", n), 1 | (kind << 1) | (int'(ns_honour) << 3));
    m_set_window(n, 1, kind, int'(ns_honour), base >> 12, limit >> 12);
  endtask

  task automatic drain();
    int status;
    longint t0 = cycle;
    reg_write(m_reg("CTRL", 0), ctrl_value | 4);
    do begin
      reg_read(m_reg("STATUS", 0), status);
      if (cycle - t0 > 20000) fail("STATUS.DRAINED never set after DRAIN_REQ");
    end while (!status[0]);
  endtask

  task automatic undrain();
    reg_write(m_reg("CTRL", 0), ctrl_value);
  endtask

  task automatic set_modes(int m0, int m1, int m2, int m3);
    reg_write(m_reg("ORD_MODE", 0), m0 | (m1 << 2) | (m2 << 4) | (m3 << 6));
    tb_mode = '{m0, m1, m2, m3};
    m_set_mode(0, m0);
    m_set_mode(1, m1);
    m_set_mode(2, m2);
    m_set_mode(3, m3);
  endtask

  task automatic setup();
    drain();
    set_window(0, 0, 1'b0, COH_BASE, COH_BASE + 64'h0fff_ffff);
    set_window(1, 1, 1'b0, NS_BASE, NS_BASE + 64'h00ff_ffff);
    set_window(2, 2, 1'b0, BLK_BASE, BLK_BASE + 64'h00ff_ffff);
    set_window(3, 0, 1'b1, NSH_BASE, NSH_BASE + 64'h00ff_ffff);
    undrain();
  endtask

  task automatic wait_quiet(longint limit = 100000);
    longint t0 = cycle;
    do begin
      @(posedge clk);
      if (cycle - t0 > limit) fail("traffic did not complete");
    end while (!ports_idle());
    repeat (10) @(posedge clk);
  endtask

  task automatic pass();
    repeat (20) @(posedge clk);
    if (expect_fault) begin
      expect_fault = 1'b0;
      fail("the planted fault was not detected");
    end
    if (m_errors() > 0) fail("reference model mismatch");
    m_final();
    if (m_errors() > 0) fail("end-of-test check failed");
    show_inbound();
    if (u_fabric.isnp_over > 0)
      fail($sformatf("%0d inbound snoops answered after their allowance", u_fabric.isnp_over));
    if (cb_on) begin
      cb_report();
      if (cb_over > 0) fail($sformatf("contention bound: %0d requests took longer than their bound", cb_over));
    end
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    // the fabric takes the inbound answers of the last edge before the reset at this negedge, so
    // the model is cleared only at the first edge in reset
    @(posedge clk);
    m_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic longint coh_line(int n);
    return (COH_BASE >> 6) + n;
  endfunction

  // directed coherent reads: miss, clean hit, modified hit
  task automatic t_dir_read();
    longint x;
    longint c0;
    // miss
    x = coh_line(16);
    c0 = u_fabric.cresp_count[0];
    dev(0, mkreq(0, 1, x * 64, 0, 6, 1));
    wait_quiet();
    if (u_fabric.cresp_count[0] != c0 + 1) fail("read miss: expected one MISS response");
    $display("read miss: done, first beat after %0d cycles", g_port[0].u_master.rd_lat_last);
    // clean hit
    x = coh_line(17);
    u_fabric.agent_op(2, x, OP_LOAD);
    c0 = u_fabric.cresp_count[1];
    dev(0, mkreq(0, 2, x * 64, 0, 6, 1));
    wait_quiet();
    if (u_fabric.cresp_count[1] != c0 + 1) fail("read clean hit: expected one CLEAN response");
    $display("read clean hit: done");
    // modified hit: data from the agent, memory refreshed once
    x = coh_line(18);
    u_fabric.agent_op(3, x, OP_STORE);
    c0 = u_fabric.cresp_count[2];
    dev(0, mkreq(0, 3, x * 64, 0, 6, 1));
    wait_quiet();
    if (u_fabric.cresp_count[2] != c0 + 1) fail("read modified hit: expected one MODIFIED response");
    if (m_line_writes(x) != 1)
      fail($sformatf("read modified hit: memory written %0d times, expected one refresh", m_line_writes(x)));
    if (!m_mem_current(x)) fail("read modified hit: memory not refreshed with the CPU line");
    u_fabric.agent_op(5, x, OP_LOAD);
    u_fabric.agent_op(6, x, OP_STORE);
    $display("read modified hit: done, memory refreshed");
    pass();
  endtask

  // directed coherent writes
  task automatic t_dir_write();
    longint x;
    longint c0;
    bit [63:0] st[$];
    // partial write, line misses everywhere
    x = coh_line(32);
    st.push_back(64'h0000_ffff_0000_00f0);
    dev_strobed(0, mkreq(1, 1, x * 64, 0, 6, 1), st);
    wait_quiet();
    if (m_line_writes(x) != 1) fail($sformatf("partial write miss: %0d memory writes, expected 1", m_line_writes(x)));
    u_fabric.agent_op(1, x, OP_LOAD);
    $display("partial write with MISS: done");
    // partial write over a modified line, merged into one full line
    x = coh_line(33);
    u_fabric.agent_op(1, x, OP_STORE);
    c0 = u_fabric.cresp_count[2];
    dev_strobed(0, mkreq(1, 2, x * 64, 0, 6, 1), st);
    wait_quiet();
    if (u_fabric.cresp_count[2] != c0 + 1) fail("partial write: expected one MODIFIED response");
    if (m_line_writes(x) != 1) fail($sformatf("partial write modified: %0d memory writes, expected one merged line", m_line_writes(x)));
    u_fabric.agent_op(2, x, OP_LOAD);
    $display("partial write with MODIFIED: merged");
    // full-line write over a modified line, CPU data dropped
    x = coh_line(34);
    u_fabric.agent_op(4, x, OP_STORE);
    c0 = u_fabric.cresp_count[2];
    dev(0, mkreq(1, 3, x * 64, 0, 6, 1));
    wait_quiet();
    if (u_fabric.cresp_count[2] != c0 + 1) fail("full write: expected one MODIFIED response");
    if (m_line_writes(x) != 1) fail($sformatf("full write modified: %0d memory writes, expected 1", m_line_writes(x)));
    u_fabric.agent_op(5, x, OP_LOAD);
    $display("full-line write with MODIFIED: CPU line dropped, one write");
    pass();
  endtask

  // non-snooped window and NS attribute in an honouring window
  task automatic t_dir_nonsnoop();
    longint prior = u_fabric.osnp_count[0] + u_fabric.osnp_count[1] + u_fabric.osnp_count[2];
    for (int i = 0; i < 8; i++) dev(1, mkreq(1, i, NS_BASE + i * 256, 3, 6, 1, 0, i[0]));
    wait_quiet();
    for (int i = 0; i < 8; i++) dev(1, mkreq(0, i, NS_BASE + i * 256, 3, 6, 1));
    for (int i = 0; i < 4; i++) dev(2, mkreq(1, i, NSH_BASE + i * 64, 0, 6, 1, user_of(7, 0, 0, 1, 0)));
    wait_quiet();
    for (int i = 0; i < 4; i++) dev(2, mkreq(0, i, NSH_BASE + i * 64, 0, 6, 1, user_of(7, 0, 0, 1, 0)));
    wait_quiet();
    for (int i = 0; i < 32; i++) u_fabric.agent_op(i % 8, (NS_BASE >> 6) + i, OP_LOAD);
    if (u_fabric.osnp_count[0] + u_fabric.osnp_count[1] + u_fabric.osnp_count[2] != prior)
      fail("non-snooped accesses issued snoops");
    pass();
  endtask

  // narrow, unaligned, WRAP and FIXED bursts
  task automatic t_dir_bursts();
    longint base = COH_BASE + 64'h4000;
    // narrow within one line and across lines
    dev(0, mkreq(1, 1, base + 8, 13, 2, 1));
    dev(0, mkreq(1, 2, base + 64 * 2 + 32, 15, 3, 1, 0, 1));
    // unaligned full-width
    dev(0, mkreq(1, 3, base + 64 * 6 + 5, 3, 6, 1));
    // wrap
    dev(0, mkreq(1, 4, base + 64 * 13, 3, 6, 2));
    dev(0, mkreq(1, 5, base + 64 * 16 + 48, 7, 4, 2));
    wait_quiet();
    dev(1, mkreq(0, 1, base + 8, 13, 2, 1));
    dev(1, mkreq(0, 2, base + 64 * 2 + 32, 15, 3, 1));
    dev(1, mkreq(0, 3, base + 64 * 6 + 5, 3, 6, 1));
    dev(1, mkreq(0, 4, base + 64 * 13, 3, 6, 2));
    dev(1, mkreq(0, 5, base + 64 * 16 + 48, 7, 4, 2));
    dev(1, mkreq(0, 6, base + 64 * 14 + 4, 15, 2, 2));
    wait_quiet();
    // fixed bursts to a non-snooped window
    dev(2, mkreq(1, 1, NS_BASE + 64'h800, 3, 6, 0));
    dev(2, mkreq(1, 2, NS_BASE + 64'h900 + 4, 5, 2, 0));
    wait_quiet();
    dev(2, mkreq(0, 1, NS_BASE + 64'h800, 3, 6, 0));
    dev(2, mkreq(0, 2, NS_BASE + 64'h900, 2, 3, 0));
    wait_quiet();
    pass();
  endtask

  // per-ID order with the oldest requests held up in the fabric
  task automatic t_dir_id_order();
    u_fabric.slow_line = coh_line(64);
    u_fabric.slow_latency = 300;
    for (int i = 0; i < 12; i++) dev(0, mkreq(1, 7, (coh_line(64) + i) * 64, 0, 6, 1, 0, i[0]));
    for (int i = 0; i < 12; i++) dev(1, mkreq(0, 9, (coh_line(64) + 16 + i) * 64, 0, 6, 1));
    wait_quiet();
    u_fabric.slow_line = coh_line(96);
    for (int i = 0; i < 12; i++) dev(1, mkreq(0, 3, (coh_line(96) + i) * 64, 0, 6, 1));
    for (int i = 0; i < 12; i++) dev(1, mkreq(0, 4 + i % 2, (coh_line(96) + 20 + i) * 64, 1, 6, 1));
    wait_quiet();
    pass();
  endtask

  // each port-level error gets its code and exactly one record
  task automatic check_record(int code, int port, int id, longint addr);
    int info, lo, hi;
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    reg_read(m_reg("ERR_LOG_ADDR_LO", 0), lo);
    reg_read(m_reg("ERR_LOG_ADDR_HI", 0), hi);
    if (!info[31]) fail($sformatf("error code %0d: no record in the queue", code));
    if (info[3:0] != code || info[5] != 0 || info[7:6] != port || info[15:8] != id)
      fail($sformatf("error record %h, expected code %0d port %0d id %0d", info, code, port, id));
    if ({hi[15:0], lo} != addr[47:0])
      fail($sformatf("error record address %h, expected %h", {hi[15:0], lo}, addr[47:0]));
    reg_write(m_reg("ERR_LOG_POP", 0), 1);
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    if (info[31]) fail($sformatf("error code %0d: more than one record (next %h)", code, info));
    $display("error code %0d: one record, port %0d id %0d address %h", code, port, id, addr);
  endtask

  task automatic t_dir_errors();
    int info;
    longint r_err0;
    longint a;
    a = COH_BASE + 64'h0fc0;
    dev(0, mkreq(1, 5, a, 1, 6, 1));
    wait_quiet();
    reg_read(m_reg("ERR_FIRST_INFO", 0), info);
    if (!info[31] || info[3:0] != 1) fail($sformatf("first error %h, expected the 4 KB crossing", info));
    check_record(1, 0, 5, a);
    a = COH_BASE + 64'h1f80;
    dev(1, mkreq(0, 6, a, 2, 6, 1));
    wait_quiet();
    check_record(1, 1, 6, a);
    a = COH_BASE + 64'h2000;
    dev(2, mkreq(1, 7, a, 1, 6, 0));
    wait_quiet();
    check_record(2, 2, 7, a);
    a = COH_BASE + 64'h2100;
    dev(3, mkreq(0, 8, a, 0, 6, 1, 0, 0, 1));
    wait_quiet();
    check_record(2, 3, 8, a);
    a = COH_BASE + 64'h2200;
    dev(3, mkreq(1, 9, a, 0, 6, 1, 0, 0, 1));
    wait_quiet();
    check_record(2, 3, 9, a);
    a = BLK_BASE + 64'h40;
    dev(0, mkreq(1, 10, a, 3, 6, 1));
    wait_quiet();
    check_record(4, 0, 10, a);
    a = BLK_BASE + 64'h80;
    dev(1, mkreq(0, 11, a, 0, 6, 1));
    wait_quiet();
    check_record(4, 1, 11, a);
    a = UNMAPPED_BASE + 64'h100;
    dev(2, mkreq(1, 12, a, 0, 6, 1));
    wait_quiet();
    check_record(4, 2, 12, a);
    a = UNMAPPED_BASE + 64'h140;
    dev(3, mkreq(0, 13, a, 1, 6, 1));
    wait_quiet();
    check_record(4, 3, 13, a);
    // bursts that AXI4 forbids
    a = COH_BASE + 64'h2300;
    dev(0, mkreq(1, 14, a, 0, 6, 3));
    wait_quiet();
    check_record(13, 0, 14, a);
    a = COH_BASE + 64'h2440;
    dev(1, mkreq(0, 15, a, 2, 6, 2));
    wait_quiet();
    check_record(13, 1, 15, a);
    a = COH_BASE + 64'h2504;
    dev(2, mkreq(0, 16, a, 3, 4, 2));
    wait_quiet();
    check_record(13, 2, 16, a);
    // poisoned write under the forward policy: performed with poison marks, then read back
    a = COH_BASE + 64'h2600;
    dev(3, mkreq(1, 17, a, 1, 6, 1, user_of(3, 0, 0, 0, 1)));
    wait_quiet();
    check_record(5, 3, 17, a);
    r_err0 = g_port[3].u_master.r_err;
    dev(3, mkreq(0, 18, a, 1, 6, 1));
    wait_quiet();
    if (g_port[3].u_master.r_err != r_err0) fail("poisoned data read back with an error response under the forward policy");
    // every record above is non-fatal
    reg_read(m_reg("IRQ_STATUS", 0), info);
    if (info[1:0] != 2'b01) fail($sformatf("IRQ_STATUS %h, expected only NONFATAL", info));
    if (irq_nonfatal || irq_fatal) fail("interrupt output high while disabled");
    reg_write(m_reg("IRQ_ENABLE", 0), 3);
    repeat (3) @(posedge clk);
    if (!irq_nonfatal || irq_fatal) fail("non-fatal interrupt output not raised when enabled");
    reg_write(m_reg("IRQ_STATUS", 0), 1);
    repeat (3) @(posedge clk);
    if (irq_nonfatal) fail("non-fatal interrupt output still high after its status was cleared");
    reg_read(m_reg("ERR_LOG_INFO", 0), info);
    $display("records read and popped one by one, interrupts checked");
    // good traffic still works
    dev(0, mkreq(1, 1, COH_BASE + 64'h3000, 3, 6, 1));
    dev(0, mkreq(0, 1, COH_BASE + 64'h3000, 3, 6, 1));
    wait_quiet();
    pass();
  endtask

  // performance counters over known traffic
  task automatic read_counter(int k, output longint v);
    int lo, hi;
    reg_read(m_reg("CNT_LO", k), lo);
    reg_read(m_reg("CNT_HI", k), hi);
    v = {hi[15:0], lo};
  endtask

  task automatic expect_counter(string name, int k, longint want);
    longint v;
    read_counter(k, v);
    $display("counter %s: %0d (expected %0d)", name, v, want);
    if (v != want) fail($sformatf("counter %s reads %0d, expected %0d", name, v, want));
  endtask

  task automatic t_dir_counters();
    reg_write(m_reg("CNT_CTRL", 0), 1);
    repeat (5) @(posedge clk);
    // port 1: three reads of two lines, two full-line writes of four lines, one partial line
    for (int i = 0; i < 3; i++) dev(1, mkreq(0, i, COH_BASE + 64'h5000 + i * 128, 1, 6, 1));
    wait_quiet();
    for (int i = 0; i < 2; i++) dev(1, mkreq(1, i, COH_BASE + 64'h6000 + i * 256, 3, 6, 1));
    wait_quiet();
    dev(1, mkreq(1, 5, COH_BASE + 64'h7000 + 8, 0, 3, 1));
    wait_quiet();
    // an agent takes one written line back, one inbound snoop
    u_fabric.agent_op(0, (COH_BASE + 64'h6000) >> 6, OP_LOAD);
    repeat (20) @(posedge clk);
    expect_counter("P_RD_LINES(1)", 4, 6);
    expect_counter("P_RD_BURSTS(1)", 6, 3);
    expect_counter("P_WR_LINES(1)", 5, 9);
    expect_counter("P_WR_BURSTS(1)", 7, 3);
    expect_counter("P_RD_LINES(0)", 0, 0);
    expect_counter("SNP_SR", 16, 6);
    expect_counter("SNP_SRI", 17, 1);
    expect_counter("SNP_SI", 18, 8);
    expect_counter("RSP_MISS", 19, 15);
    expect_counter("RSP_CLEAN", 20, 0);
    expect_counter("RSP_MOD", 21, 0);
    expect_counter("INSNP", 22, u_fabric.isnp_count);
    pass();
  endtask

  // a read behind its own port's write to a line held by another port's read
  task automatic t_dir_read_behind_write();
    longint x = coh_line(200);
    bit [63:0] st[$];
    u_fabric.slow_line = x;
    u_fabric.slow_latency = 300;
    dev(1, mkreq(0, 1, x * 64, 0, 6, 1));
    repeat (30) @(posedge clk);
    st.push_back(64'h00ff_0000_0000_ff00);
    dev_strobed(0, mkreq(1, 2, x * 64, 0, 6, 1), st);
    dev(0, mkreq(0, 3, x * 64, 0, 6, 1));
    wait_quiet();
    // the same with an agent taking the line while the write owns it
    x = coh_line(201);
    u_fabric.slow_line = coh_line(202);
    dev(0, mkreq(1, 4, coh_line(202) * 64, 0, 6, 1));
    dev_strobed(0, mkreq(1, 5, x * 64, 0, 6, 1), st);
    dev(0, mkreq(0, 6, x * 64, 0, 6, 1));
    repeat (120) @(posedge clk);
    u_fabric.agent_op(3, x, OP_LOAD);
    wait_quiet();
    u_fabric.agent_op(4, x, OP_LOAD);
    pass();
  endtask

  // random traffic over shared lines
  function automatic req_t rand_req(int p, int pool_lines, int user_mask);
    req_t r;
    int kind = $urandom % 100;
    int line = $urandom % pool_lines;
    longint a;
    r.write = $urandom % 2;
    r.id = $urandom % 4 == 0 ? $urandom % 256 : $urandom % 8;
    // NS is not honoured in window 0, so it must not change anything there
    r.user = user_of($urandom % 65536, $urandom % 4 == 0, $urandom % 4 == 0, $urandom % 8 == 0,
                     r.write && $urandom % 50 == 0) & user_mask;
    r.partial = $urandom % 3 == 0;
    r.lock = 0;
    r.bad_last = 1'b0;
    if (kind < 10) begin
      // non-snooped window
      a = NS_BASE + longint'($urandom % 64) * 64;
      r.burst = 1;
      r.size = 6;
      r.len = $urandom % 4;
    end else if (kind < 60) begin
      a = COH_BASE + longint'(line) * 64;
      r.burst = 1;
      r.size = 6;
      r.len = $urandom % 4;
    end else if (kind < 75) begin
      r.size = $urandom % 6;
      a = COH_BASE + longint'(line) * 64 + ($urandom % 64);
      r.burst = 1;
      r.len = $urandom % 16;
    end else if (kind < 90) begin
      r.size = 3 + $urandom % 4;
      r.len = (1 << (1 + $urandom % 3)) - 1;
      a = COH_BASE + longint'(line) * 64;
      a = a & ~((longint'(1) << r.size) - 1);
      r.burst = 2;
    end else begin
      a = COH_BASE + longint'(line) * 64 + ($urandom % 64);
      r.size = 6;
      r.len = $urandom % 3;
      r.burst = 1;
    end
    // keep INCR bursts inside their 4 KB page
    if (r.burst == 1 && ((a & 12'hfff) + (longint'(r.len) + 1) * (longint'(1) << r.size) > 4096))
      a = a & ~longint'(12'hfff);
    r.addr = a;
    return r;
  endfunction

  task automatic t_rand(int per_port, int pool_lines, bit pressure);
    int mode_sel = $urandom % 3;
    int user_mask = 32'hf_ffff;
    void'($value$plusargs("requests=%d", per_port));
    void'($value$plusargs("modes=%d", mode_sel));
    if (mode_sel == 0) set_modes(0, 0, 0, 0);
    else if (mode_sel == 1) set_modes(1, 1, 0, 2);
    else set_modes(2, 2, 1, 2);
    $display("random traffic: %0d requests per port over %0d lines, modes %0d", per_port,
             pool_lines, mode_sel);
    if (pressure) begin
      port_pressure(20, 15, 20, 25, 25);
      mem_pressure(15, 15, 15, 40);
      u_fabric.snp_jitter = 30;
      u_fabric.sdata_delay_max = 3;
      u_fabric.osnp_stall = 15;
      for (int p = 0; p < NPORT; p++) begin
        case (p)
          0: g_port[0].u_master.w_early = 1'b1;
          2: g_port[2].u_master.w_early = 1'b1;
          default: ;
        endcase
      end
    end
    for (int i = 0; i < pool_lines; i++) u_fabric.pool.push_back(coh_line(i));
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    for (int n = 0; n < per_port; n++) begin
      for (int p = 0; p < NPORT; p++) dev(p, rand_req(p, pool_lines, user_mask));
      while (queued(0) > 6 || queued(1) > 6 || queued(2) > 6 || queued(3) > 6) @(posedge clk);
    end
    wait_quiet(200000);
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    repeat (200) @(posedge clk);
    for (int i = 0; i < pool_lines; i++) u_fabric.agent_op(i % 8, coh_line(i), OP_LOAD);
    pass();
  endtask

  // memory errors on reads and write-backs, one per about 40 memory accesses
  task automatic t_mem_errors();
    for (int s = 0; s < NSLICE; s++) begin
      case (s)
        0: begin g_slice[0].u_mem.rd_err_every = 37; g_slice[0].u_mem.wr_err_every = 41; end
        1: begin g_slice[1].u_mem.rd_err_every = 43; g_slice[1].u_mem.wr_err_every = 39; g_slice[1].u_mem.err_code = 3; end
        2: begin g_slice[2].u_mem.rd_err_every = 41; g_slice[2].u_mem.wr_err_every = 37; end
        default: begin g_slice[3].u_mem.rd_err_every = 39; g_slice[3].u_mem.wr_err_every = 43; g_slice[3].u_mem.err_code = 3; end
      endcase
    end
    t_rand(150, 48, 1'b0);
  endtask

  // agents take lines the bridge owns behind a stalled commit head
  task automatic t_insnp_release();
    longint head = coh_line(300);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 400;
    dev(0, mkreq(1, 1, head * 64, 0, 6, 1, 0, 1));
    for (int i = 1; i <= 12; i++) dev(0, mkreq(1, 1, (head + i) * 64, 0, 6, 1, 0, i[0]));
    repeat (150) @(posedge clk);
    for (int i = 1; i <= 12; i++) begin
      u_fabric.agent_op(i % 8, head + i, i % 3 == 0 ? OP_STORE : OP_LOAD);
    end
    wait_quiet();
    for (int i = 0; i <= 12; i++) u_fabric.agent_op((i + 3) % 8, head + i, OP_LOAD);
    $display("inbound snoops answered RELEASED: %0d", u_fabric.isnp_released);
    // eight agents contending for 16 lines that the ports keep writing
    u_fabric.slow_line = -1;
    for (int i = 0; i < 16; i++) u_fabric.pool.push_back(coh_line(320 + i));
    u_fabric.store_pct = 40;
    u_fabric.agent_think = 4;
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    for (int n = 0; n < 150; n++) begin
      for (int p = 0; p < NPORT; p++)
        dev(p, mkreq($urandom % 3 != 0, $urandom % 4, (coh_line(320) + $urandom % 16) * 64, 0, 6, 1, 0, $urandom % 2));
      while (queued(0) > 4 || queued(1) > 4 || queued(2) > 4 || queued(3) > 4) @(posedge clk);
    end
    wait_quiet();
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    repeat (100) @(posedge clk);
    pass();
  endtask

  // reset in mid-traffic, then an access in the first cycle after reset
  task automatic t_reset_traffic();
    for (int i = 0; i < 32; i++) u_fabric.pool.push_back(coh_line(i));
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    port_pressure(10, 10, 10, 10, 10);
    for (int n = 0; n < 60; n++)
      for (int p = 0; p < NPORT; p++) dev(p, rand_req(p, 32, 32'hf_ffff));
    repeat (700) @(posedge clk);
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    reset_pulse(8);
    repeat (4) @(posedge clk);
    // registers return to their reset values, so the windows are programmed again
    setup();
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 1;
    for (int n = 0; n < 30; n++)
      for (int p = 0; p < NPORT; p++) dev(p, rand_req(p, 32, 32'hf_ffff));
    wait_quiet();
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    // requests presented in the first cycle after reset, which must be answered DECERR
    // because the window table is back at its reset value
    @(negedge clk);
    rst_n = 1'b0;
    m_reset();
    for (int i = 0; i < NUM_WINDOWS; i++) m_set_window(i, 0, 0, 0, 0, 0);
    repeat (4) @(negedge clk);
    port_pressure(0, 0, 0, 0, 0);
    for (int p = 0; p < NPORT; p++) begin
      dev(p, mkreq(1, 1, COH_BASE + p * 64, 0, 6, 1));
      dev(p, mkreq(0, 2, COH_BASE + p * 64 + 4096, 0, 6, 1));
    end
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (s_awvalid != 4'hf || s_arvalid != 4'hf) fail("requests not presented in the first cycle after reset");
    wait_quiet();
    setup();
    for (int p = 0; p < NPORT; p++) dev(p, mkreq(0, 3, COH_BASE + p * 64, 0, 6, 1));
    wait_quiet();
    pass();
  endtask

`ifndef BHM_TB_NO_PROBE
  // write path hold times, taken at the ports of the block and of its units. a line is stamped
  // at each step; its intervals are counted when its burst's B arrives inside the window
  localparam int WP_SEQS = 512;
  localparam int WP_AW = 0;
  localparam int WP_SENT = 1;
  localparam int WP_ALLOC = 2;
  localparam int WP_SNOOP = 3;
  localparam int WP_OWNED = 4;
  localparam int WP_COMMIT = 5;
  localparam int WP_WHS = 6;
  localparam int WP_MB = 7;
  localparam int WP_B = 8;
  localparam int WP_LAST_W = 9;
  localparam int WP_HOLD = 10;
  localparam int WP_TRK = 11;
  localparam int WP_ROWS = NPORT + NSLICE;
  localparam int WP_FIGURES = 12;
  function automatic string wp_name(int figure);
    case (figure)
      WP_AW: return "AW to line sent";
      WP_SENT: return "line sent to allocation";
      WP_ALLOC: return "allocation to snoop issue";
      WP_SNOOP: return "snoop issue to owned";
      WP_OWNED: return "owned to commit";
      WP_COMMIT: return "commit to memory W handshake";
      WP_WHS: return "memory W handshake to memory B";
      WP_MB: return "memory B to device B";
      WP_LAST_W: return "burst, AW to last W";
      WP_HOLD: return "burst entry and window line, AW to B";
      default: return "write tracker, allocation to free";
    endcase
  endfunction

  bit     wp_on = 1'b0;
  longint wp_from;
  longint wp_to;
  longint wp_time[NPORT][WP_SEQS][WP_B+1];
  int     wp_slice[NPORT][WP_SEQS];
  longint wp_aw_q[NPORT][$];
  longint wp_tag_aw[NPORT][MAX_BURSTS];
  longint wp_bq_base[NPORT][$];
  int     wp_bq_lines[NPORT][$];
  int     wp_trk_port[NSLICE][NUM_WR_TRK];
  int     wp_trk_seq[NSLICE][NUM_WR_TRK];
  longint wp_trk_alloc[NSLICE][NUM_WR_TRK];
  int     wp_mw_q[NSLICE][$];
  longint wp_sum[WP_ROWS][WP_FIGURES];
  longint wp_max[WP_ROWS][WP_FIGURES];
  longint wp_n[WP_ROWS][WP_FIGURES];
  longint wp_rel[NPORT][2];

  function automatic void wp_add(int row, int figure, longint value);
    wp_sum[row][figure] += value;
    wp_n[row][figure]++;
    if (value > wp_max[row][figure]) wp_max[row][figure] = value;
  endfunction

  function automatic void wp_stamp(int p, int seq, int step);
    wp_time[p][seq % WP_SEQS][step] = cycle;
  endfunction

  // a write tracker's line, or -1 when the tracker index is not a write tracker
  function automatic int wp_trk_key(int s, int trk);
    int w = trk - RD_TRK;
    if (w < 0 || w >= WR_TRK) return -1;
    return w;
  endfunction

  function automatic void wp_finish(int p, longint base, int lines);
    for (int i = 0; i < lines; i++) begin
      int seq = int'((base + i) % WP_SEQS);
      wp_time[p][seq][WP_B] = cycle;
      if (!wp_on || wp_time[p][seq][WP_AW] < wp_from) continue;
      for (int k = 0; k < WP_B; k++) begin
        longint d = wp_time[p][seq][k+1] - wp_time[p][seq][k];
        wp_add(p, k, d);
        wp_add(NPORT + wp_slice[p][seq], k, d);
      end
      wp_add(p, WP_HOLD, cycle - wp_time[p][seq][WP_AW]);
    end
  endfunction

  for (genvar p = 0; p < NPORT; p++) begin : g_wprobe_port
    always @(posedge clk) begin
      if (!rst_n) begin
        wp_aw_q[p].delete();
        wp_bq_base[p].delete();
        wp_bq_lines[p].delete();
      end else begin
        if (s_awvalid[p] && s_awready[p]) wp_aw_q[p].push_back(cycle);
        if (u_dut.g_port[p].u_port.u_aw.o_table_alloc && wp_aw_q[p].size() > 0) begin
          automatic longint t = wp_aw_q[p].pop_front();
          automatic int lines = int'(u_dut.g_port[p].u_port.u_aw.o_table_lines);
          automatic longint base = longint'(u_dut.g_port[p].u_port.u_aw.o_table_base);
          wp_tag_aw[p][u_dut.g_port[p].u_port.u_aw.i_table_tag] = t;
          for (int i = 0; i < lines; i++) wp_time[p][(base + i) % WP_SEQS][WP_AW] = t;
          wp_bq_base[p].push_back(base);
          wp_bq_lines[p].push_back(lines);
        end
        if (u_dut.g_port[p].u_port.u_w.o_wdone_valid) begin
          automatic longint t = wp_tag_aw[p][u_dut.g_port[p].u_port.u_w.o_wdone_tag];
          if (wp_on && t >= wp_from) wp_add(p, WP_LAST_W, cycle - t);
        end
        if (u_dut.g_port[p].u_port.o_wline_valid)
          wp_stamp(p, int'(u_dut.g_port[p].u_port.o_wline.seq), WP_SENT);
        if (s_bvalid[p] && s_bready[p] && wp_bq_base[p].size() > 0)
          wp_finish(p, wp_bq_base[p].pop_front(), wp_bq_lines[p].pop_front());
        for (int s = 0; s < NSLICE; s++) begin
          if (wp_on && u_dut.g_port[p].u_ord.o_rel_rsp_valid[s])
            wp_rel[p][u_dut.g_port[p].u_ord.o_rel_rsp[s].granted]++;
        end
      end
    end
  end

  for (genvar s = 0; s < NSLICE; s++) begin : g_wprobe_slice
    always @(posedge clk) begin
      if (!rst_n) begin
        wp_mw_q[s].delete();
      end else begin
        automatic int w;
        if (u_dut.g_slice[s].u_slice.u_trk.o_wa_valid) begin
          automatic int p = int'(u_dut.g_slice[s].u_slice.u_trk.o_wa.port);
          automatic int seq = int'(u_dut.g_slice[s].u_slice.u_trk.o_wa.seq);
          w = int'(u_dut.g_slice[s].u_slice.u_trk.o_wa.w);
          wp_trk_port[s][w] = p;
          wp_trk_seq[s][w] = seq;
          wp_trk_alloc[s][w] = cycle;
          wp_slice[p][seq % WP_SEQS] = s;
          wp_stamp(p, seq, WP_ALLOC);
          wp_time[p][seq % WP_SEQS][WP_SNOOP] = -1;
        end
        if (u_dut.g_slice[s].u_slice.o_osnp_valid && u_dut.g_slice[s].u_slice.i_osnp_ready) begin
          w = wp_trk_key(s, int'(u_dut.g_slice[s].u_slice.o_osnp.tag.trk));
          // the first snoop of a write; a reacquire after a release counts in snoop to owned
          if (w >= 0 && wp_time[wp_trk_port[s][w]][wp_trk_seq[s][w] % WP_SEQS][WP_SNOOP] < 0)
            wp_stamp(wp_trk_port[s][w], wp_trk_seq[s][w], WP_SNOOP);
        end
        if (u_dut.g_slice[s].u_slice.o_evt_valid && u_dut.g_slice[s].u_slice.o_evt.kind == OEVT_OWNED)
          wp_stamp(int'(u_dut.g_slice[s].u_slice.o_evt.port), int'(u_dut.g_slice[s].u_slice.o_evt.seq),
                   WP_OWNED);
        for (int p = 0; p < NPORT; p++) begin
          if (u_dut.g_slice[s].u_slice.i_commit_valid[p] &&
              u_dut.g_slice[s].u_slice.i_commit[p].kind == CMT_COMMIT) begin
            w = wp_trk_key(s, int'(u_dut.g_slice[s].u_slice.i_commit[p].trk));
            if (w >= 0) wp_stamp(wp_trk_port[s][w], wp_trk_seq[s][w], WP_COMMIT);
          end
        end
        // memory writes complete in issue order, so the B is matched through a queue
        if (u_dut.g_slice[s].u_slice.u_mem.o_wr_hs_valid) begin
          w = wp_trk_key(s, int'(u_dut.g_slice[s].u_slice.u_mem.o_wr_hs.trk));
          if (w >= 0 && u_dut.g_slice[s].u_slice.u_mem.o_wr_hs.kind == MWR_WRITEBACK) begin
            wp_stamp(wp_trk_port[s][w], wp_trk_seq[s][w], WP_WHS);
            wp_mw_q[s].push_back(wp_trk_port[s][w] * WP_SEQS + wp_trk_seq[s][w] % WP_SEQS);
          end else begin
            wp_mw_q[s].push_back(-1);
          end
        end
        if (u_dut.g_slice[s].u_slice.u_mem.o_wr_rsp_valid && wp_mw_q[s].size() > 0) begin
          automatic int key = wp_mw_q[s].pop_front();
          if (key >= 0) wp_time[key / WP_SEQS][key % WP_SEQS][WP_MB] = cycle;
        end
        for (int f = 0; f < WR_TRK; f++) begin
          if (u_dut.g_slice[s].u_slice.u_own.o_wfree[f] && wp_on && wp_trk_alloc[s][f] >= wp_from)
            wp_add(NPORT + s, WP_TRK, cycle - wp_trk_alloc[s][f]);
        end
      end
    end
  end

  function automatic void wp_report();
    string line;
    for (int row = 0; row < WP_ROWS; row++) begin
      $display("%s %0d hold times in cycles, mean / max (lines, bursts or trackers counted):",
               row < NPORT ? "port" : "slice", row < NPORT ? row : row - NPORT);
      if (row < NPORT)
        $display("  releases granted %0d, refused %0d", wp_rel[row][1], wp_rel[row][0]);
      for (int f = 0; f < WP_FIGURES; f++) begin
        if (wp_n[row][f] == 0) continue;
        $display("  %-38s %7.1f / %5d  (%0d)", wp_name(f),
                 real'(wp_sum[row][f]) / real'(wp_n[row][f]), wp_max[row][f], wp_n[row][f]);
      end
    end
    $display("budget at 0.76 lines per cycle: burst entry and window line 337 cycles from AW, write tracker 84 cycles from allocation");
  endfunction
`endif

  // line rate of the streaming tests, the requirement's figure for every port
  localparam real PERF_LINE_RATE = 0.76;

  function automatic perf_sample_t perf_sample(int p, bit read);
    case (p)
      0: return g_port[0].u_master.sample(read);
      1: return g_port[1].u_master.sample(read);
      2: return g_port[2].u_master.sample(read);
      default: return g_port[3].u_master.sample(read);
    endcase
  endfunction

  function automatic void perf_open(bit read, output perf_sample_t start[NPORT]);
    for (int p = 0; p < NPORT; p++) start[p] = perf_sample(p, read);
  endfunction

  // prints each port's figures since perf_open and returns the lowest line rate
  function automatic real perf_close(bit read, perf_sample_t start[NPORT], longint window);
    perf_sample_t now;
    real rate;
    real lowest = 1.0e9;
    int lowest_port = 0;
    longint latency_sum = 0;
    longint latency_count = 0;
    for (int p = 0; p < NPORT; p++) begin
      now = perf_sample(p, read);
      rate = real'(now.lines - start[p].lines) / real'(window);
      if (read) begin
        $display("port %0d: %0d lines returned in %0d cycles, %.3f lines per cycle (target %.2f), %0d bursts completed, ARVALID waited %0d cycles, AR to first R %.1f cycles on average",
                 p, now.lines - start[p].lines, window, rate, PERF_LINE_RATE,
                 now.bursts - start[p].bursts, now.addr_wait - start[p].addr_wait,
                 real'(now.latency_sum - start[p].latency_sum) /
                 real'(now.latency_count - start[p].latency_count));
      end else begin
        $display("port %0d: %0d lines accepted in %0d cycles, %.3f lines per cycle (target %.2f), %0d bursts completed, AWVALID waited %0d cycles, WVALID waited %0d cycles",
                 p, now.lines - start[p].lines, window, rate, PERF_LINE_RATE,
                 now.bursts - start[p].bursts, now.addr_wait - start[p].addr_wait,
                 now.data_wait - start[p].data_wait);
      end
      latency_sum += now.latency_sum - start[p].latency_sum;
      latency_count += now.latency_count - start[p].latency_count;
      if (rate < lowest) begin
        lowest = rate;
        lowest_port = p;
      end
    end
    $display("lowest rate %.3f lines per cycle, port %0d (target %.2f)", lowest, lowest_port,
             PERF_LINE_RATE);
    if (read)
      $display("AR to first R %.1f cycles on average over %0d bursts of the four ports",
               real'(latency_sum) / real'(latency_count), latency_count);
    return lowest;
  endfunction

  // four ports stream ordered 256-byte writes to distinct lines while agents check flags
  task automatic t_perf_write();
    perf_sample_t start[NPORT];
    longint next_addr[NPORT];
    longint window = 20000;
    longint warm = 2000;
    longint t_start;
    bit miss = 1'b0;
    for (int p = 0; p < NPORT; p++) next_addr[p] = COH_BASE + 64'h0100_0000 * (p + 1);
    // +no_agents measures the ports alone, for diagnosis only
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = $test$plusargs("no_agents") ? 0 : 2;
    u_fabric.agent_think = 200;
    t_start = cycle;
    fork
      begin
        while (cycle < t_start + warm + window + 10) begin
          for (int p = 0; p < NPORT; p++)
            if (queued(p) < 8) begin
              dev(p, mkreq(1, p, next_addr[p], 3, 6, 1, user_of(p, 0, 0, 0, 0)));
              for (int i = 0; i < 4; i++) u_fabric.stream[p].push_back((next_addr[p] >> 6) + i);
              next_addr[p] += 256;
            end
          @(posedge clk);
        end
      end
      begin
        repeat (warm) @(posedge clk);
`ifndef BHM_TB_NO_PROBE
        wp_from = cycle;
        wp_on = 1'b1;
`endif
        perf_open(1'b0, start);
        repeat (window) @(posedge clk);
`ifndef BHM_TB_NO_PROBE
        wp_on = 1'b0;
        wp_report();
`endif
        $display("agents: %0d flag-after-data loads, %0d inbound snoops, longest answer %0d cycles",
                 u_fabric.agent_ops.sum(), u_fabric.isnp_count, u_fabric.isnp_max);
        if (perf_close(1'b0, start, window) < PERF_LINE_RATE) miss = 1'b1;
      end
    join
    for (int a = 0; a < NAGENT; a++) u_fabric.agent_mode[a] = 0;
    wait_quiet();
    if (miss) fail("write rate below 0.76 lines per cycle on at least one port");
    pass();
  endtask

  // idle coherent misses, AR handshake to first R beat
  function automatic longint mem_ar_cycle(int s);
    case (s)
      0: return g_slice[0].u_mem.last_ar_cycle;
      1: return g_slice[1].u_mem.last_ar_cycle;
      2: return g_slice[2].u_mem.last_ar_cycle;
      default: return g_slice[3].u_mem.last_ar_cycle;
    endcase
  endfunction

  function automatic longint mem_r_cycle(int s);
    case (s)
      0: return g_slice[0].u_mem.last_r_cycle;
      1: return g_slice[1].u_mem.last_r_cycle;
      2: return g_slice[2].u_mem.last_r_cycle;
      default: return g_slice[3].u_mem.last_r_cycle;
    endcase
  endfunction

  task automatic t_perf_read_latency();
    longint worst = 0;
    for (int p = 0; p < NPORT; p++)
      for (int i = 0; i < 4; i++) begin
        longint a = COH_BASE + 64'h0080_0000 + (p * 4 + i) * 64 * 5;
        int s = m_slice_of(a >> 6);
        dev(p, mkreq(0, i, a, 0, 6, 1));
        wait_quiet();
        $display("port %0d read %0d (slice %0d): first R beat %0d cycles after AR; memory AR at +%0d, memory R at +%0d, device R at +%0d",
                 p, i, s, rd_lat_last(p),
                 mem_ar_cycle(s) - ar_cycle(p), mem_r_cycle(s) - ar_cycle(p), rd_lat_last(p));
      end
    for (int p = 0; p < NPORT; p++) if (rd_lat_max(p) > worst) worst = rd_lat_max(p);
    $display("idle coherent miss latency: worst %0d cycles (target 176)", worst);
    if (worst > 176) fail($sformatf("idle read latency %0d cycles exceeds 176", worst));
    pass();
  endtask


  // k-th coherent line from a base that belongs to slice s
  function automatic longint slice_line(longint base_line, int s, int k);
    longint line = base_line;
    int found = 0;
    forever begin
      if (m_slice_of(line) == s) begin
        if (found == k) return line;
        found++;
      end
      line++;
    end
  endfunction

  // full-line write answered MODIFIED and released before commit, and the same with an abort
  task automatic t_dr1();
    longint head = coh_line(400);
    longint x = slice_line(coh_line(410), (m_slice_of(head) + 1) % 4, 0);
    longint y = slice_line(coh_line(420), (m_slice_of(head) + 2) % 4, 0);
    req_t r;
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 300;
    u_fabric.agent_op(1, x, OP_STORE);
    dev(0, mkreq(1, 1, head * 64, 0, 6, 1));
    dev(0, mkreq(1, 2, x * 64, 0, 6, 1));
    repeat (120) @(posedge clk);
    if (u_fabric.cresp_count[2] == 0) fail("full-line write was not answered MODIFIED");
    // the write is owned and not committed: the agent must see its own line
    u_fabric.agent_op(2, x, OP_LOAD);
    $display("agent read the released line at cycle %0d", cycle);
    wait_quiet();
    u_fabric.agent_op(3, x, OP_LOAD);
    // abort: a full-line burst with a misplaced WLAST over a modified line
    u_fabric.agent_op(3, y, OP_STORE);
    r = mkreq(1, 3, y * 64, 1, 6, 1);
    r.bad_last = 1'b1;
    dev(1, r);
    wait_quiet();
    u_fabric.agent_op(4, y, OP_LOAD);
    u_fabric.agent_op(4, y + 1, OP_LOAD);
    check_record(3, 1, 3, y * 64);
    pass();
  endtask

  // every write tracker of one slice holds a partial write to a CPU-dirty line behind a stalled head
  task automatic t_dr2();
    longint head = slice_line(coh_line(500), 0, 0);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 400;
    for (int p = 0; p < NPORT; p++)
      for (int k = 0; k < 24; k++) u_fabric.agent_op((p + k) % 8, slice_line(coh_line(520), 0, p * 24 + k), OP_STORE);
    dev(0, mkreq(1, 0, head * 64, 0, 6, 1, 0, 1));
    for (int k = 0; k < 24; k++)
      for (int p = 0; p < NPORT; p++)
        dev(p, mkreq(1, 1 + k % 4, slice_line(coh_line(520), 0, p * 24 + k) * 64, 0, 6, 1, 0, 1));
    wait_quiet();
    for (int k = 0; k < 96; k++) u_fabric.agent_op(k % 8, slice_line(coh_line(520), 0, k), OP_LOAD);
    pass();
  endtask

  // an agent reads a line while the refresh after an SR answered MODIFIED is held back by memory
  task automatic t_dr3();
    longint x = coh_line(600);
    int s = m_slice_of(x);
    u_fabric.agent_op(0, x, OP_STORE);
    mem_hold(s, 1'b1, x);
    dev(0, mkreq(0, 1, x * 64, 0, 6, 1));
    repeat (80) @(posedge clk);
    fork
      u_fabric.agent_op(1, x, OP_LOAD);
      begin
        repeat (300) @(posedge clk);
        mem_hold(s, 1'b0, x);
      end
    join
    wait_quiet();
    if (m_line_writes(x) != 1) fail($sformatf("refresh written %0d times, expected once", m_line_writes(x)));
    u_fabric.agent_op(2, x, OP_STORE);
    u_fabric.agent_op(3, x, OP_LOAD);
    pass();
  endtask

  // non-snooped data lines and a coherent flag, data held back by memory
  task automatic t_dr4();
    longint d = (NS_BASE >> 6) + 8;
    longint f = coh_line(700);
    int s = m_slice_of(d);
    bit done = 1'b0;
    mem_hold(s, 1'b1, d);
    for (int i = 0; i < 3; i++) begin
      dev(0, mkreq(1, 1, d * 64, 0, 6, 1));
      dev(0, mkreq(1, 2, f * 64, 0, 6, 1));
    end
    fork
      begin
        repeat (400) @(posedge clk);
        mem_hold(s, 1'b0, d);
        wait_quiet();
        done = 1'b1;
      end
      begin
        while (!done) begin
          u_fabric.agent_op(1, f, OP_LOAD);
          u_fabric.agent_op(1, d, OP_LOAD);
          u_fabric.agent_op(1, f, OP_EVICT);
          repeat (5) @(posedge clk);
        end
      end
    join
    pass();
  endtask

  // a read fetched before its ordering point, an agent reads and then writes the line
  task automatic t_m1();
    longint y = coh_line(900);
    longint x = coh_line(910);
    u_fabric.slow_line = y;
    u_fabric.slow_latency = 300;
    dev(0, mkreq(1, 1, y * 64, 0, 6, 1));
    dev(0, mkreq(0, 2, x * 64, 0, 6, 1));
    repeat (100) @(posedge clk);
    u_fabric.agent_op(2, x, OP_LOAD);
    repeat (50) @(posedge clk);
    u_fabric.agent_op(2, x, OP_STORE);
    wait_quiet();
    pass();
  endtask

  // a non-snooped read ordered after a stalled write, its line written by an agent meanwhile
  task automatic t_r2_nonsnoop_read();
    longint y = coh_line(920);
    longint x = (NS_BASE >> 6) + 40;
    u_fabric.slow_line = y;
    u_fabric.slow_latency = 300;
    dev(0, mkreq(1, 3, y * 64, 0, 6, 1));
    dev(0, mkreq(0, 4, x * 64, 0, 6, 1));
    repeat (150) @(posedge clk);
    u_fabric.agent_op(3, x, OP_STORE);
    wait_quiet();
    pass();
  endtask

  // requests of all ports to one line in the same cycles
  task automatic t_p2();
    for (int n = 0; n < 24; n++) begin
      longint x = coh_line(940 + n / 3);
      for (int p = 0; p < NPORT; p++)
        dev(p, mkreq(p % 2 == 0 || n % 2 == 0, p, x * 64, 0, 6, 1, 0, (n + p) % 2));
      repeat (n % 4) @(posedge clk);
    end
    wait_quiet();
    for (int n = 0; n < 8; n++) u_fabric.agent_op(n, coh_line(940 + n), OP_LOAD);
    $display("inbound answers with an allowance above %0d cycles: %0d", u_fabric.isnp_limit,
             u_fabric.isnp_extended);
    pass();
  endtask

  // a commit head stalled for about 200 cycles behind a backlog of owned lines, the backlog snooped
  task automatic t_dr9();
    longint head = coh_line(800);
    u_fabric.slow_line = head;
    u_fabric.slow_latency = 210;
    dev(0, mkreq(1, 0, head * 64, 0, 6, 1));
    for (int i = 0; i < 30; i++) dev(0, mkreq(1, 1 + i % 8, (head + 1 + 4 * i) * 64, 3, 6, 1));
    repeat (120) @(posedge clk);
    for (int a = 0; a < NAGENT; a++) begin
      automatic int agent = a;
      fork
        for (int k = 0; k < 15; k++) begin
          u_fabric.agent_op(agent, head + 1 + (agent * 15 + k) % 120, OP_LOAD);
          repeat (3) @(posedge clk);
        end
      join_none
    end
    wait fork;
    wait_quiet();
    $display("backlog snooped: %0d inbound snoops, longest answer %0d cycles", u_fabric.isnp_count,
             u_fabric.isnp_max);
    $display("inbound answers with an allowance above %0d cycles: %0d", u_fabric.isnp_limit,
             u_fabric.isnp_extended);
    pass();
  endtask

  `include "bhm_tb_tests_faults.svh"
  `include "bhm_tb_tests_sameline.svh"
  `include "bhm_tb_tests_accept.svh"
  `include "bhm_tb_tests_bound.svh"
  `include "bhm_tb_tests_occupancy.svh"
  `include "bhm_tb_tests_handover.svh"
  `include "bhm_tb_tests_inbound.svh"
  `include "bhm_tb_tests_holders.svh"
  `include "bhm_tb_tests_refetch.svh"
  `include "bhm_tb_tests_nonsnooped.svh"
  `include "bhm_tb_tests_perf_read.svh"
  `include "bhm_tb_tests_bugs.svh"
  `include "bhm_tb_tests_readpath.svh"
  `include "bhm_tb_tests_rbuf.svh"

  initial begin
    int seed = 1;
    longint v;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dir_read";
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("max_cycles=%d", v)) max_cycles = v;
    if ($value$plusargs("req_limit=%d", v)) req_limit = v;
    void'($urandom(seed));
    m_init(seed);
    $display("test %s seed %0d", test_name, seed);
    // exploration only: run past the design's own assertions to see what the model reports
    if ($test$plusargs("rtl_assert_off")) $assertoff(0, u_dut);
    // leaves reset after one edge of its own, from the power-up state
    if (test_name == "reset_one_cycle") t_reset_one_cycle();
    rst_n = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    setup();
    case (test_name)
      "dir_read": t_dir_read();
      "dir_write": t_dir_write();
      "dir_nonsnoop": t_dir_nonsnoop();
      "dir_bursts": t_dir_bursts();
      "dir_id_order": t_dir_id_order();
      "dir_errors": t_dir_errors();
      "dir_read_behind_write": t_dir_read_behind_write();
      "dir_counters": t_dir_counters();
      "rand": t_rand(300, 48, 1'b1);
      "rand_nopressure": t_rand(300, 48, 1'b0);
      "insnp_release": t_insnp_release();
      "reset_traffic": t_reset_traffic();
      "perf_write": t_perf_write();
      "perf_read_latency": t_perf_read_latency();
      "perf_read": t_perf_read();
      "mem_errors": t_mem_errors();
      "m1": t_m1();
      "r2_nonsnoop_read": t_r2_nonsnoop_read();
      "p2": t_p2();
      "dr1": t_dr1();
      "dr2": t_dr2();
      "dr3": t_dr3();
      "dr4": t_dr4();
      "dr9": t_dr9();
      "fab_dr1_abort": t_fab_dr1_abort();
      "fab_dr6": t_fab_dr6();
      "fab_late": t_fab_late();
      "fab_dr8": t_fab_dr8();
      "fab_dr10": t_fab_dr10();
      "fab_r2_crossing": t_fab_r2_crossing();
      "fab_r2_writeback": t_fab_r2_writeback();
      "fab_r2_spec_read": t_fab_r2_spec_read();
      "fab_random": t_fab_random();
      "r2_read_election_starvation": t_r2_read_election_starvation();
      "p1_refusal_after_free": t_p1_refusal_after_free();
      "p3_cam_holder_leaves": t_p3_cam_holder_leaves();
      "p4_inbound_behind_alloc": t_p4_inbound_behind_alloc();
      "read_fetched_then_written": t_read_fetched_then_written();
      "p5_refetch_rejoins_idle_line": t_p5_refetch_rejoins_idle_line();
      "fab_each": t_fab_each();
      "uc4": t_uc4();
      "yield": t_yield();
      "fatal_poison": t_fatal_poison();
      "drain": t_drain();
      "irq": t_irq();
      "ido_tail_wrap": t_ido_tail_wrap();
      "bound_nonhead_owner": t_bound_nonhead_owner();
      "bound_two_lines": t_bound_two_lines();
      "occ_reads": t_occ_reads();
      "occ_writes": t_occ_writes();
      "occ_no_leak": t_occ_no_leak();
      "inbound_quarantine": t_inbound_quarantine();
      "sl1_offsets": t_sl1_offsets();
      "sl2_stuck_head": t_sl2_stuck_head();
      "sl3_head_stream": t_sl3_head_stream();
      "sl4_failed_first": t_sl4_failed_first();
      "sl5_answers_queued": t_sl5_answers_queued();
      "c2_yield_refresh": t_c2_yield_refresh();
      "c3_owned_stream": t_c3_owned_stream();
      "c4_yield_quarantine": t_c4_yield_quarantine();
      "h3_quarantine_end": t_h3_quarantine_end();
      "c6_abort_after_yield": t_c6_abort_after_yield();
      "handover_same_port": t_handover_same_port();
      "handover_two_ports": t_handover_two_ports();
      "handover_agent_load": t_handover_agent_load();
      "m6_successor_queued": t_m6_successor_queued();
      "c4_yield_no_snoop": t_c4_yield_no_snoop();
      "poison_stale_fetch": t_poison_stale_fetch();
      "poison_clean_bytes": t_poison_clean_bytes();
      "h2_inbound_around_yield": t_h2_inbound_around_yield();
      "isnp_miss_stream": t_isnp_miss_stream();
      "inbound_failed_write": t_inbound_failed_write();
      "inbound_failed_writeback": t_inbound_failed_writeback();
      "inbound_nonsnooped_write": t_inbound_nonsnooped_write();
      "inbound_quarantine_read": t_inbound_quarantine_read();
      "ro_si_clean": t_ro_si_clean();
      "refetch_failed_timeout": t_refetch_failed_timeout();
      "refetch_failed_memory": t_refetch_failed_memory();
      "refetch_spec_drain": t_refetch_spec_drain();
      "refetch_once": t_refetch_once();
      "h2_nonsnooped_yield": t_h2_nonsnooped_yield();
      "wrap_read_one_line": t_wrap_read_one_line();
      "drained_sticky": t_drained_sticky();
      "fail_before_validation": t_fail_before_validation();
      "readpath": t_readpath();
      "rbuf_memory_snoop_long": t_rbuf_memory_snoop_long();
      "rbuf_memory_snoop_short": t_rbuf_memory_snoop_short();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  end
