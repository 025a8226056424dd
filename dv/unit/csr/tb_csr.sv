module tb_csr;
  import bhm_pkg::*;

  // register offsets of the register map
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_VERSION = 12'h004;
  localparam logic [11:0] R_HWCFG = 12'h008;
  localparam logic [11:0] R_CTRL = 12'h010;
  localparam logic [11:0] R_STATUS = 12'h014;
  localparam logic [11:0] R_TIMEOUT = 12'h018;
  localparam logic [11:0] R_ORD_MODE = 12'h01C;
  localparam logic [11:0] R_CNT_CTRL = 12'h020;
  localparam logic [11:0] R_FIRST_INFO = 12'h040;
  localparam logic [11:0] R_FIRST_ADDR_LO = 12'h044;
  localparam logic [11:0] R_FIRST_ADDR_HI = 12'h048;
  localparam logic [11:0] R_LOG_INFO = 12'h050;
  localparam logic [11:0] R_LOG_ADDR_LO = 12'h054;
  localparam logic [11:0] R_LOG_ADDR_HI = 12'h058;
  localparam logic [11:0] R_LOG_POP = 12'h05C;
  localparam logic [11:0] R_LOG_OVERFLOW = 12'h060;
  localparam logic [11:0] R_IRQ_STATUS = 12'h070;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h074;

  localparam int CYCLE_LIMIT = 400_000;

  logic clk;
  logic rst_n;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;

  // status and events
  cfg_t cfg;
  logic [NUM_PORTS-1:0] port_idle;
  logic [NUM_SLICES-1:0] slice_idle;
  port_perf_t [NUM_PORTS-1:0] port_perf;
  slice_perf_t [NUM_SLICES-1:0] slice_perf;
  logic [NUM_ERR_CODES-1:0] err_count_evt;
  logic [NUM_PORTS-1:0] port_err_valid;
  logic [NUM_PORTS-1:0] port_err_ready;
  err_evt_t [NUM_PORTS-1:0] port_err;
  logic [NUM_SLICES-1:0] slice_err_valid;
  logic [NUM_SLICES-1:0] slice_err_ready;
  err_evt_t [NUM_SLICES-1:0] slice_err;

  // error log wiring
  logic log_pop;
  logic log_valid;
  err_evt_t log_head;
  logic [15:0] log_overflow;
  logic first_valid;
  err_evt_t first_err;
  logic first_clear;
  logic [1:0] irq_status;
  logic [1:0] irq_clear;
  logic [1:0] irq_enable;
  logic irq_nonfatal;
  logic irq_fatal;

  bhm_err u_err (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_port_err_valid (port_err_valid),
    .o_port_err_ready (port_err_ready),
    .i_port_err       (port_err),
    .i_slice_err_valid(slice_err_valid),
    .o_slice_err_ready(slice_err_ready),
    .i_slice_err      (slice_err),
    .i_log_pop        (log_pop),
    .o_log_valid      (log_valid),
    .o_log_head       (log_head),
    .o_log_overflow   (log_overflow),
    .i_first_clear    (first_clear),
    .o_first_valid    (first_valid),
    .o_first_err      (first_err),
    .i_irq_enable     (irq_enable),
    .i_irq_clear      (irq_clear),
    .o_irq_status     (irq_status),
    .o_count_evt      (err_count_evt),
    .o_irq_nonfatal   (irq_nonfatal),
    .o_irq_fatal      (irq_fatal)
  );

  bhm_csr u_csr (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_psel        (psel),
    .i_penable     (penable),
    .i_pwrite      (pwrite),
    .i_paddr       (paddr),
    .i_pwdata      (pwdata),
    .i_pstrb       (pstrb),
    .i_pprot       (pprot),
    .o_pready      (pready),
    .o_prdata      (prdata),
    .o_pslverr     (pslverr),
    .o_cfg         (cfg),
    .i_port_idle   (port_idle),
    .i_slice_idle  (slice_idle),
    .i_port_perf   (port_perf),
    .i_slice_perf  (slice_perf),
    .i_err_count   (err_count_evt),
    .o_log_pop     (log_pop),
    .i_log_valid   (log_valid),
    .i_log_head    (log_head),
    .i_log_overflow(log_overflow),
    .o_first_clear (first_clear),
    .i_first_valid (first_valid),
    .i_first_err   (first_err),
    .o_irq_enable  (irq_enable),
    .o_irq_clear   (irq_clear),
    .i_irq_status  (irq_status)
  );

  int cycle;
  int checks;
  string test;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: cycle watchdog expired");
      $fatal(1);
    end
  end

  task automatic fail(string reason);
    $display("TEST FAILED: %s: %s (cycle %0d)", test, reason, cycle);
    $fatal(1);
  endtask

  task automatic check(bit ok, string reason);
    checks++;
    if (!ok) fail(reason);
  endtask

  // inputs change at the falling edge, outputs are sampled there as well
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      waits++;
      if (waits > 4) fail("PREADY never asserted");
      @(negedge clk);
    end
    check(waits == 1, $sformatf("transfer took %0d wait states instead of one", waits));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    check(!pready, "PREADY held after the transfer");
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit exp_err = 0, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    check(err == exp_err, $sformatf("write 0x%03x: PSLVERR %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    apb(1'b0, addr, '0, '0, data, err);
    check(err == exp_err, $sformatf("read 0x%03x: PSLVERR %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic expect_rd(logic [11:0] addr, logic [31:0] exp, bit exp_err = 0);
    logic [31:0] data;
    rd(addr, data, exp_err);
    check(data === exp, $sformatf("read 0x%03x = 0x%08x, expected 0x%08x", addr, data, exp));
  endtask

  function automatic logic [11:0] win_reg(int n, int field);
    return 12'(12'h100 + 32 * n + 4 * field);
  endfunction

  function automatic logic [11:0] cnt_lo(int k);
    return 12'(12'h400 + 8 * k);
  endfunction

  task automatic read_cnt(int k, output logic [47:0] value);
    logic [31:0] lo;
    logic [31:0] hi;
    rd(cnt_lo(k), lo);
    rd(12'(cnt_lo(k) + 4), hi);
    check(hi[31:16] == '0, "counter HI reserved bits set");
    value = {hi[15:0], lo};
  endtask

  task automatic expect_cnt(int k, logic [47:0] exp);
    logic [47:0] value;
    read_cnt(k, value);
    check(value == exp, $sformatf("counter %0d = %0d, expected %0d", k, value, exp));
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    port_err_valid = '0;
    slice_err_valid = '0;
    port_perf = '0;
    slice_perf = '0;
    port_idle = '1;
    slice_idle = '1;
    idle(3);
    check(!pready && !irq_nonfatal && !irq_fatal, "output high in reset");
    rst_n = 1'b1;
  endtask

  // error sources
  function automatic err_evt_t make_evt(err_code_e code, bit fatal, int src, int unit, int n);
    err_evt_t evt;
    evt.code  = code;
    evt.fatal = fatal;
    evt.src   = err_src_e'(src);
    evt.unit  = 2'(unit);
    evt.id    = src ? 8'h00 : 8'(n);
    evt.addr  = {16'(n), 26'($urandom()), 6'(src ? 0 : $urandom())};
    return evt;
  endfunction

  // hand one event to a source, held until it is taken
  task automatic send_evt(int src, int unit, err_evt_t evt);
    @(negedge clk);
    if (src == 0) begin
      port_err_valid[unit] = 1'b1;
      port_err[unit] = evt;
      while (!port_err_ready[unit]) @(negedge clk);
      @(negedge clk);
      port_err_valid[unit] = 1'b0;
    end else begin
      slice_err_valid[unit] = 1'b1;
      slice_err[unit] = evt;
      while (!slice_err_ready[unit]) @(negedge clk);
      @(negedge clk);
      slice_err_valid[unit] = 1'b0;
    end
  endtask

  task automatic expect_log_head(err_evt_t evt);
    expect_rd(R_LOG_INFO, {1'b1, 15'b0, evt.id, evt.unit, evt.src, evt.fatal, evt.code});
    expect_rd(R_LOG_ADDR_LO, evt.addr[31:0]);
    expect_rd(R_LOG_ADDR_HI, {16'b0, evt.addr[47:32]});
  endtask

  task automatic expect_first(err_evt_t evt);
    expect_rd(R_FIRST_INFO, {1'b1, 15'b0, evt.id, evt.unit, evt.src, evt.fatal, evt.code});
    expect_rd(R_FIRST_ADDR_LO, evt.addr[31:0]);
    expect_rd(R_FIRST_ADDR_HI, {16'b0, evt.addr[47:32]});
  endtask

  // reset values of every register and of the configuration
  task automatic t_reset_values();
    test = "reset_values";
    expect_rd(R_ID, 32'h0042_484D);
    expect_rd(R_VERSION, 32'h0001_0000);
    expect_rd(R_HWCFG, 32'h2010_0404);
    expect_rd(R_CTRL, 32'h1);
    expect_rd(R_STATUS, 32'h0000_FF00);
    expect_rd(R_TIMEOUT, 32'd512);
    expect_rd(R_ORD_MODE, 32'h0);
    expect_rd(R_CNT_CTRL, 32'h0);
    expect_rd(R_FIRST_INFO, 32'h0);
    expect_rd(R_FIRST_ADDR_LO, 32'h0);
    expect_rd(R_FIRST_ADDR_HI, 32'h0);
    expect_rd(R_LOG_INFO, 32'h0);
    expect_rd(R_LOG_ADDR_LO, 32'h0);
    expect_rd(R_LOG_ADDR_HI, 32'h0);
    expect_rd(R_LOG_POP, 32'h0);
    expect_rd(R_LOG_OVERFLOW, 32'h0);
    expect_rd(R_IRQ_STATUS, 32'h0);
    expect_rd(R_IRQ_ENABLE, 32'h0);
    for (int n = 0; n < NUM_WINDOWS; n++) begin
      for (int f = 0; f < 5; f++) expect_rd(win_reg(n, f), 32'h0);
    end
    for (int k = 0; k < 28; k++) expect_cnt(k, 0);
    for (int c = 1; c < 14; c++) expect_cnt(32 + c, 0);
    check(cfg.spec_en == 1'b1 && cfg.poison_fatal == 1'b0 && cfg.drain_req == 1'b0,
          "cfg control after reset");
    check(cfg.timeout == 10'd512, "cfg timeout after reset");
    for (int p = 0; p < NUM_PORTS; p++)
      check(cfg.ord_mode[p] == ORD_STRICT, "cfg mode after reset");
    for (int n = 0; n < NUM_WINDOWS; n++)
      check(!cfg.windows[n].enable, "window enabled after reset");
  endtask

  // unmapped addresses, read-only and write-only registers
  task automatic t_decode();
    logic [11:0] holes[$];
    test = "decode";
    holes = '{
        12'h00C,
        12'h024,
        12'h03C,
        12'h04C,
        12'h05C + 12'h8,
        12'h068,
        12'h078,
        12'h0FC,
        12'h114,
        12'h118,
        12'h11C,
        12'h2F4,
        12'h300,
        12'h3FC,
        12'h4E0,
        12'h4FC,
        12'h500,
        12'h504,
        12'h570,
        12'h5FC,
        12'h600,
        12'h7FC,
        12'hFFC
    };
    foreach (holes[i]) begin
      expect_rd(holes[i], 32'h0, 1);
      wr(holes[i], 32'hFFFF_FFFF, 1);
    end
    // bits 1:0 of the address are ignored
    expect_rd(12'h001, 32'h0042_484D);
    expect_rd(12'h016, 32'h0000_FF00);
    // read-only registers ignore writes without an error
    wr(R_ID, 32'h1234_5678);
    wr(R_VERSION, 32'h0);
    wr(R_HWCFG, 32'h0);
    wr(R_STATUS, 32'hFFFF_FFFF);
    wr(R_LOG_INFO, 32'h7FFF_FFFF);
    wr(R_LOG_OVERFLOW, 32'hFFFF);
    wr(cnt_lo(16), 32'hFFFF_FFFF);
    wr(12'(cnt_lo(16) + 4), 32'hFFFF_FFFF);
    expect_rd(R_ID, 32'h0042_484D);
    expect_rd(R_HWCFG, 32'h2010_0404);
    expect_cnt(16, 0);
    // the last counter word is mapped
    expect_rd(12'h56C, 32'h0);
  endtask

  // global control, timeout range and ordering modes
  task automatic t_modes();
    test = "modes";
    wr(R_CTRL, 32'hFFFF_FFF8);
    expect_rd(R_CTRL, 32'h0);
    check(!cfg.spec_en && !cfg.poison_fatal && !cfg.drain_req, "cfg control not cleared");
    wr(R_CTRL, 32'h3);
    expect_rd(R_CTRL, 32'h3);
    check(cfg.spec_en && cfg.poison_fatal && !cfg.drain_req, "cfg control not set");
    wr(R_CTRL, 32'h1);

    // timeout limits
    wr(R_TIMEOUT, 32'd63, 1);
    expect_rd(R_TIMEOUT, 32'd512);
    wr(R_TIMEOUT, 32'd0, 1);
    wr(R_TIMEOUT, 32'd513, 1);
    wr(R_TIMEOUT, 32'd1023, 1);
    expect_rd(R_TIMEOUT, 32'd512);
    wr(R_TIMEOUT, 32'd64);
    expect_rd(R_TIMEOUT, 32'd64);
    check(cfg.timeout == 10'd64, "cfg timeout 64");
    wr(R_TIMEOUT, 32'd512);
    check(cfg.timeout == 10'd512, "cfg timeout 512");
    // reserved bits are ignored; 0x400 + 300 leaves 300 in the field
    wr(R_TIMEOUT, 32'h0000_0400 + 32'd300);
    expect_rd(R_TIMEOUT, 32'd300);
    wr(R_TIMEOUT, 32'hFFFF_FC00 + 32'd300);
    expect_rd(R_TIMEOUT, 32'd300);
    // the check applies to the merged value: low byte 0x40 over 0x200 gives 576
    wr(R_TIMEOUT, 32'd512);
    wr(R_TIMEOUT, 32'h0000_0040, 1, 4'b0001);
    expect_rd(R_TIMEOUT, 32'd512);
    wr(R_TIMEOUT, 32'd256);
    wr(R_TIMEOUT, 32'h0000_0080, 0, 4'b0001);
    expect_rd(R_TIMEOUT, 32'd384);
    wr(R_TIMEOUT, 32'h0000_0000, 0, 4'b1110);
    expect_rd(R_TIMEOUT, 32'd128);
    wr(R_TIMEOUT, 32'd512);

    // ordering modes
    wr(R_ORD_MODE, 32'b10_01_00_10);
    expect_rd(R_ORD_MODE, 32'b10_01_00_10);
    check(
        cfg.ord_mode[0] == ORD_RO_IDO && cfg.ord_mode[1] == ORD_STRICT &&
          cfg.ord_mode[2] == ORD_RO && cfg.ord_mode[3] == ORD_RO_IDO,
        "cfg ordering modes");
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr(R_ORD_MODE, 32'(2'b11) << (2 * p), 1);
      expect_rd(R_ORD_MODE, 32'b10_01_00_10);
    end
    wr(R_ORD_MODE, 32'hFFFF_FF00);
    expect_rd(R_ORD_MODE, 32'h0);
  endtask

  // window table and the drain handshake
  task automatic t_windows();
    logic [35:0] base;
    logic [35:0] limit;
    test = "windows";
    port_idle = '1;
    slice_idle = '1;

    // refused while not drained
    wr(win_reg(3, 0), 32'h1234, 1);
    wr(win_reg(3, 4), 32'h1, 1);
    expect_rd(win_reg(3, 0), 32'h0);
    expect_rd(win_reg(3, 4), 32'h0);

    // drain requested while a port is busy
    port_idle = 4'b1011;
    wr(R_CTRL, 32'h5);
    check(cfg.drain_req, "cfg drain request");
    idle(3);
    expect_rd(R_STATUS, 32'h0000_FB00);
    wr(win_reg(0, 0), 32'h1, 1);
    port_idle  = '1;
    slice_idle = 4'b0111;
    idle(3);
    expect_rd(R_STATUS, 32'h0000_7F00);
    wr(win_reg(0, 0), 32'h1, 1);
    slice_idle = '1;
    idle(3);
    expect_rd(R_STATUS, 32'h0000_FF01);

    // every window, base and limit over 36 bits
    for (int n = 0; n < NUM_WINDOWS; n++) begin
      base  = {$urandom(), $urandom()};
      limit = {$urandom(), $urandom()};
      wr(win_reg(n, 0), base[31:0]);
      wr(win_reg(n, 1), {28'hFFF_FFFF, base[35:32]});
      wr(win_reg(n, 2), limit[31:0]);
      wr(win_reg(n, 3), {28'h0, limit[35:32]});
      wr(win_reg(n, 4), 32'(n % 3) << 1 | 32'(n % 2) << 3 | 32'h1);
      expect_rd(win_reg(n, 0), base[31:0]);
      expect_rd(win_reg(n, 1), {28'h0, base[35:32]});
      expect_rd(win_reg(n, 2), limit[31:0]);
      expect_rd(win_reg(n, 3), {28'h0, limit[35:32]});
      expect_rd(win_reg(n, 4), 32'(n % 3) << 1 | 32'(n % 2) << 3 | 32'h1);
      check(cfg.windows[n].base == base && cfg.windows[n].limit == limit,
            "cfg window page numbers");
      check(
          cfg.windows[n].enable && int'(cfg.windows[n].kind) == n % 3 &&
            cfg.windows[n].ns_honour == 1'(n % 2),
          "cfg window control");
      wr(win_reg(n, 4), 32'h7, 1);
      expect_rd(win_reg(n, 4), 32'(n % 3) << 1 | 32'(n % 2) << 3 | 32'h1);
    end
    // byte strobes on a window
    wr(win_reg(5, 0), 32'hAABB_CCDD);
    wr(win_reg(5, 0), 32'h1122_3344, 0, 4'b1010);
    expect_rd(win_reg(5, 0), 32'h11BB_33DD);

    // a slice busy with an inbound snoop keeps the drained state
    slice_idle = 4'b1110;
    idle(2);
    expect_rd(R_STATUS, 32'h0000_EF01);
    wr(win_reg(5, 1), 32'h0);
    expect_rd(win_reg(5, 1), 32'h0);
    slice_idle = '1;
    idle(2);

    // clearing the request ends it too
    wr(R_CTRL, 32'h1);
    check(!cfg.drain_req, "cfg drain request cleared");
    expect_rd(R_STATUS, 32'h0000_FF00);
    wr(win_reg(5, 0), 32'h0, 1);
    wr(win_reg(5, 4), 32'h0, 1);
    expect_rd(win_reg(5, 0), 32'h11BB_33DD);
  endtask

  // performance counters
  task automatic t_counters();
    logic [47:0] value;
    logic [31:0] lo;
    logic [31:0] hi;
    test = "counters";
    wr(R_CNT_CTRL, 32'h1);
    idle(4);

    // port events: port p pulses each of its counters a different number of times
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 10 * (p + 1); i++) begin
        @(negedge clk);
        port_perf[p].rd_line  = 1'b1;
        port_perf[p].wr_line  = (i % 2 == 0);
        port_perf[p].rd_burst = (i % 5 == 0);
        port_perf[p].wr_burst = (i < 3);
      end
      @(negedge clk);
      port_perf[p] = '0;
    end

    // slice events: several slices in one cycle add up
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_SLICES; s++) begin
        slice_perf[s].snoop        = 3'(i % 8);
        slice_perf[s].cresp        = (s <= i % 4) ? 3'b111 : 3'b000;
        slice_perf[s].insnp        = 1'b1;
        slice_perf[s].release_done = (s == 0);
        slice_perf[s].stall        = (s == 1) && (i < 7);
        slice_perf[s].refetch      = (s >= 2);
        slice_perf[s].replay       = (i == 0);
        slice_perf[s].timeout      = (s == 3) && (i % 2 == 1);
      end
    end
    @(negedge clk);
    slice_perf = '0;
    idle(4);

    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_cnt(4 * p, 48'(10 * (p + 1)));
      expect_cnt(4 * p + 1, 48'(5 * (p + 1)));
      expect_cnt(4 * p + 2, 48'(2 * (p + 1)));
      expect_cnt(4 * p + 3, 48'd3);
    end
    // i % 8 over 0..19: bits 0 and 1 set 10 times, bit 2 set 8 times, in every slice
    expect_cnt(16, 48'd40);
    expect_cnt(17, 48'd40);
    expect_cnt(18, 48'd32);
    // slices 0..(i%4) per cycle: 5 * (1 + 2 + 3 + 4)
    expect_cnt(19, 48'd50);
    expect_cnt(20, 48'd50);
    expect_cnt(21, 48'd50);
    expect_cnt(22, 48'd80);
    expect_cnt(23, 48'd20);
    expect_cnt(24, 48'd7);
    expect_cnt(25, 48'd40);
    expect_cnt(26, 48'd4);
    expect_cnt(27, 48'd10);

    // counter clear
    wr(R_CNT_CTRL, 32'h1);
    idle(4);
    for (int k = 0; k < 28; k++) expect_cnt(k, 0);
    expect_rd(R_CNT_CTRL, 32'h0);
    // a clear with its byte strobe low does nothing
    port_perf[1].rd_line = 1'b1;
    @(negedge clk);
    port_perf[1].rd_line = 1'b0;
    idle(4);
    wr(R_CNT_CTRL, 32'h1, 0, 4'b1110);
    idle(4);
    expect_cnt(4, 48'd1);

    // carry into bits 47:32, with the low word preset close to its wrap
    force u_csr.u_cnt.lo_r[5] = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_csr.u_cnt.lo_r[5];
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      port_perf[1].wr_line = 1'b1;
    end
    @(negedge clk);
    port_perf[1].wr_line = 1'b0;
    idle(4);
    expect_cnt(5, 48'h1_0000_0003);

    // a HI read after the LO read of another counter returns the live bits of its own counter
    rd(cnt_lo(4), lo);
    rd(12'(cnt_lo(5) + 4), hi);
    check(hi == 32'h1, "live HI word of counter 5");
    rd(cnt_lo(5), lo);
    rd(12'(cnt_lo(4) + 4), hi);
    check(hi == 32'h0, "live HI word of counter 4");

    // LO then HI is consistent while the counter keeps counting through a wrap
    force u_csr.u_cnt.lo_r[16] = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_csr.u_cnt.lo_r[16];
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          @(negedge clk);
          for (int s = 0; s < NUM_SLICES; s++) slice_perf[s].snoop[0] = 1'b1;
        end
        @(negedge clk);
        slice_perf = '0;
      end
      begin
        logic [47:0] last;
        last = '0;
        for (int i = 0; i < 8; i++) begin
          read_cnt(16, value);
          check(value >= last, $sformatf("counter went back from 0x%012x to 0x%012x", last, value));
          check(value >= 48'h0_FFFF_FFF0 && value <= 48'h1_0000_0090, $sformatf(
                "torn counter value 0x%012x", value));
          last = value;
        end
      end
    join
    idle(4);
    expect_cnt(16, 48'h0_FFFF_FFF0 + 48'd160);
    wr(R_CNT_CTRL, 32'h1);
    idle(4);
    expect_cnt(16, 0);
    expect_cnt(5, 0);

    // the 48-bit value wraps to zero
    force u_csr.u_cnt.lo_r[7] = 32'hFFFF_FFFF;
    force u_csr.u_cnt.hi_r[7] = 16'hFFFF;
    @(negedge clk);
    release u_csr.u_cnt.lo_r[7];
    release u_csr.u_cnt.hi_r[7];
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      port_perf[1].wr_burst = 1'b1;
    end
    @(negedge clk);
    port_perf[1].wr_burst = 1'b0;
    idle(4);
    expect_cnt(7, 48'd2);
  endtask

  // first error, record queue, overflow and interrupts
  task automatic t_errors();
    err_evt_t sent[$];
    err_evt_t evt;
    logic [31:0] data;
    int code_count[NUM_ERR_CODES];
    test = "errors";
    wr(R_CNT_CTRL, 32'h1);
    idle(4);

    // one event from each source in turn
    for (int i = 0; i < 8; i++) begin
      evt = make_evt(err_code_e'(1 + i), 1'b0, i / 4, i % 4, i);
      send_evt(i / 4, i % 4, evt);
      sent.push_back(evt);
      code_count[1+i]++;
      idle(6);
    end
    expect_first(sent[0]);
    expect_rd(R_IRQ_STATUS, 32'h1);
    check(!irq_nonfatal && !irq_fatal, "interrupt while disabled");
    for (int i = 0; i < 8; i++) begin
      expect_log_head(sent[i]);
      wr(R_LOG_POP, 32'h1);
    end
    expect_rd(R_LOG_INFO, 32'h0);
    expect_rd(R_LOG_ADDR_LO, 32'h0);
    expect_rd(R_LOG_ADDR_HI, 32'h0);
    wr(R_LOG_POP, 32'h1);
    expect_rd(R_LOG_INFO, 32'h0);
    expect_rd(R_LOG_OVERFLOW, 32'h0);

    // first error is held until cleared, then the next event is taken
    evt = make_evt(ERR_TIMEOUT, 1'b0, 1, 2, 77);
    send_evt(1, 2, evt);
    code_count[ERR_TIMEOUT]++;
    idle(6);
    expect_first(sent[0]);
    wr(R_FIRST_INFO, 32'h7FFF_FFFF);
    expect_first(sent[0]);
    wr(R_FIRST_INFO, 32'h8000_0000);
    expect_rd(R_FIRST_INFO, 32'h0);
    expect_rd(R_FIRST_ADDR_LO, 32'h0);
    expect_rd(R_FIRST_ADDR_HI, 32'h0);
    evt = make_evt(ERR_RPOISON, 1'b1, 0, 3, 78);
    send_evt(0, 3, evt);
    code_count[ERR_RPOISON]++;
    idle(6);
    expect_first(evt);
    expect_rd(R_IRQ_STATUS, 32'h3);
    wr(R_LOG_POP, 32'h1);
    wr(R_LOG_POP, 32'h1);

    // interrupts follow status and enable
    wr(R_IRQ_ENABLE, 32'h2);
    idle(2);
    check(!irq_nonfatal && irq_fatal, "fatal interrupt only");
    wr(R_IRQ_ENABLE, 32'h3);
    idle(2);
    check(irq_nonfatal && irq_fatal, "both interrupts");
    wr(R_IRQ_STATUS, 32'h1);
    expect_rd(R_IRQ_STATUS, 32'h2);
    check(!irq_nonfatal && irq_fatal, "non-fatal interrupt cleared");
    wr(R_IRQ_STATUS, 32'h2, 0, 4'b1110);
    expect_rd(R_IRQ_STATUS, 32'h2);
    wr(R_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_rd(R_IRQ_STATUS, 32'h0);
    check(!irq_nonfatal && !irq_fatal, "interrupts cleared");
    evt = make_evt(ERR_DECODE, 1'b0, 0, 1, 79);
    send_evt(0, 1, evt);
    code_count[ERR_DECODE]++;
    idle(6);
    check(irq_nonfatal && !irq_fatal, "non-fatal interrupt raised");
    expect_rd(R_IRQ_STATUS, 32'h1);
    wr(R_IRQ_ENABLE, 32'h0);
    idle(2);
    check(!irq_nonfatal, "non-fatal interrupt masked");
    wr(R_IRQ_STATUS, 32'h3);
    wr(R_LOG_POP, 32'h1);
    expect_rd(R_LOG_INFO, 32'h0);

    // every source at once, 5 events each: 32 recorded in some order, 8 counted as lost
    sent.delete();
    for (int src = 0; src < 8; src++) begin
      automatic int source = src;
      fork
        begin
          for (int n = 0; n < 5; n++) begin
            err_evt_t e;
            e = make_evt(err_code_e'(1 + (source + n) % 13), 1'b0, source / 4, source % 4,
                         source * 16 + n);
            sent.push_back(e);
            code_count[1+(source+n)%13]++;
            send_evt(source / 4, source % 4, e);
          end
        end
      join_none
    end
    wait fork;
    // up to two events per source may still sit in the intake buffers
    idle(30);
    expect_rd(R_LOG_OVERFLOW, 32'd8);
    begin
      int per_source_last[8];
      for (int i = 0; i < 8; i++) per_source_last[i] = -1;
      for (int i = 0; i < 32; i++) begin
        logic [31:0] info;
        logic [31:0] lo;
        logic [31:0] hi;
        int found;
        int source;
        rd(R_LOG_INFO, info);
        rd(R_LOG_ADDR_LO, lo);
        rd(R_LOG_ADDR_HI, hi);
        check(info[31], "record missing");
        found = -1;
        foreach (sent[j]) begin
          if ({1'b1, 15'b0, sent[j].id, sent[j].unit, sent[j].src, sent[j].fatal, sent[j].code}
              == info && sent[j].addr == {hi[15:0], lo})
            found = j;
        end
        check(found >= 0, "record never sent");
        source = int'(sent[found].src) * 4 + int'(sent[found].unit);
        check(int'(sent[found].addr[47:32]) % 16 > per_source_last[source],
              "records of one source out of order");
        per_source_last[source] = int'(sent[found].addr[47:32]) % 16;
        sent.delete(found);
        wr(R_LOG_POP, 32'h1);
      end
    end
    expect_rd(R_LOG_INFO, 32'h0);
    expect_rd(R_LOG_OVERFLOW, 32'd8);

    // error counters include the lost events
    for (int c = 1; c < NUM_ERR_CODES; c++) expect_cnt(32 + c, 48'(code_count[c]));

    // the overflow count stops at 65,535
    for (int i = 0; i < 32; i++) send_evt(1, 0, make_evt(ERR_STRAY, 1'b0, 1, 0, i));
    for (int src = 0; src < 8; src++) begin
      automatic int source = src;
      fork
        begin
          for (int n = 0; n < 8200; n++) begin
            send_evt(source / 4, source % 4, make_evt(ERR_STRAY, 1'b0, source / 4, source % 4, n));
          end
        end
      join_none
    end
    wait fork;
    idle(30);
    expect_rd(R_LOG_OVERFLOW, 32'd65535);
    expect_cnt(32 + ERR_STRAY, 48'(code_count[ERR_STRAY] + 32 + 8 * 8200));
    rd(R_LOG_INFO, data);
    check(data[31] && data[3:0] == 4'(ERR_STRAY), "queue head after overflow");

    // an event lost to the full queue still reaches the first error and the interrupt status
    wr(R_FIRST_INFO, 32'h8000_0000);
    wr(R_IRQ_STATUS, 32'h3);
    evt = make_evt(ERR_WPOISON, 1'b1, 0, 2, 91);
    send_evt(0, 2, evt);
    idle(8);
    expect_first(evt);
    expect_rd(R_IRQ_STATUS, 32'h2);
    expect_rd(R_LOG_OVERFLOW, 32'd65535);
    rd(R_LOG_INFO, data);
    check(data[3:0] == 4'(ERR_STRAY), "lost event entered the queue");
  endtask

  // an access in the first cycle after reset
  task automatic t_reset_first_cycle();
    logic [31:0] data;
    bit err;
    test = "reset_first_cycle";

    // state to be cleared: modes, windows, counters, log, first error and interrupts
    wr(R_TIMEOUT, 32'd100);
    wr(R_ORD_MODE, 32'h55);
    wr(R_IRQ_ENABLE, 32'h3);
    wr(R_CTRL, 32'h6);
    idle(3);
    wr(win_reg(2, 4), 32'h1);
    for (int i = 0; i < 5; i++) send_evt(1, 1, make_evt(ERR_TIMEOUT, 1'b1, 1, 1, i));
    @(negedge clk);
    port_perf[0].rd_line = 1'b1;
    idle(6);
    check(irq_fatal, "fatal interrupt before reset");

    // reset in the middle of a transfer, with events still arriving
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = R_TIMEOUT;
    pwdata  = 32'd200;
    pstrb   = 4'hF;
    slice_err_valid[2] = 1'b1;
    slice_err[2] = make_evt(ERR_STRAY, 1'b0, 1, 2, 9);
    @(negedge clk);
    rst_n   = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    slice_err_valid = '0;
    port_perf = '0;
    check(!pready && !irq_fatal && !irq_nonfatal, "outputs high in reset");
    idle(1);

    // setup phase in the first cycle with reset released
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = R_TIMEOUT;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready, "PREADY in the second access cycle after reset");
    data = prdata;
    err  = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(!err && data == 32'd512, "first read after reset");

    expect_rd(R_CTRL, 32'h1);
    expect_rd(R_ORD_MODE, 32'h0);
    expect_rd(R_IRQ_ENABLE, 32'h0);
    expect_rd(R_IRQ_STATUS, 32'h0);
    expect_rd(win_reg(2, 4), 32'h0);
    expect_rd(R_FIRST_INFO, 32'h0);
    expect_rd(R_LOG_INFO, 32'h0);
    expect_rd(R_LOG_OVERFLOW, 32'h0);
    expect_cnt(0, 0);
    expect_cnt(32 + ERR_TIMEOUT, 0);
    check(cfg.spec_en && !cfg.drain_req && cfg.timeout == 10'd512 && !cfg.windows[2].enable,
          "cfg after reset");
  endtask

  initial begin
    string name;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    cycle = 0;
    checks = 0;
    if (!$value$plusargs("test=%s", name)) name = "";
    reset_dut();
    idle(2);
    case (name)
      "reset_values": t_reset_values();
      "decode": t_decode();
      "modes": t_modes();
      "windows": t_windows();
      "counters": t_counters();
      "errors": t_errors();
      "reset_first_cycle": t_reset_first_cycle();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $fatal(1);
      end
    endcase
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
