module tb_xbar
  import bhm_pkg::*;
#(
    parameter int PORTS  = NUM_PORTS,
    parameter int SLICES = NUM_SLICES
);

  localparam int SLICE_SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  // traffic patterns
  localparam int MODE_RANDOM = 0;
  localparam int MODE_HOTSPOT = 1;
  localparam int MODE_STREAM = 2;
  localparam int MODE_DRAIN = 3;

  // drain mode: port 0 fills its write queues, then the slices pop them as a slice does
  localparam int DRAIN_PERIOD = 64;
  localparam int DRAIN_FILL = 40;
  localparam int DRAIN_LINES = SLICES * XQ_DEPTH;
  localparam int DRAIN_BOUND = 7;

  // stream mode pairs port n with slice n, so a port or slice without a partner stays idle
  localparam int STREAM_PAIRS = (PORTS < SLICES) ? PORTS : SLICES;

  localparam int CYCLE_LIMIT = 200_000;

  logic clk;
  logic rst_n;

  // port requests
  logic [PORTS-1:0] wline_valid;
  logic [PORTS-1:0][SLICE_SEL_W-1:0] wline_slice;
  wline_t [PORTS-1:0] wline;
  logic [PORTS-1:0][SLICES-1:0] wline_credit;
  logic [PORTS-1:0] rline_valid;
  logic [PORTS-1:0][SLICE_SEL_W-1:0] rline_slice;
  rline_t [PORTS-1:0] rline;
  logic [PORTS-1:0][SLICES-1:0] rline_credit;

  // queue heads
  logic [SLICES-1:0][PORTS-1:0] wq_valid;
  wline_t [SLICES-1:0][PORTS-1:0] wq;
  logic [SLICES-1:0][PORTS-1:0] wq_pop;
  logic [SLICES-1:0][PORTS-1:0] rq_valid;
  rline_t [SLICES-1:0][PORTS-1:0] rq;
  logic [SLICES-1:0][PORTS-1:0] rq_pop;

  // slice to port
  logic [SLICES-1:0] slice_wcpl_valid;
  logic [SLICES-1:0] slice_wcpl_ready;
  wcpl_t [SLICES-1:0] slice_wcpl;
  logic [PORTS-1:0] port_wcpl_valid;
  wcpl_t [PORTS-1:0] port_wcpl;
  logic [SLICES-1:0] slice_place_valid;
  logic [SLICES-1:0] slice_place_ready;
  place_t [SLICES-1:0] slice_place;
  logic [PORTS-1:0] port_place_valid;
  place_t [PORTS-1:0] port_place;
  logic [SLICES-1:0] slice_pdata_valid;
  logic [SLICES-1:0] slice_pdata_ready;
  pdata_t [SLICES-1:0] slice_pdata;
  logic [PORTS-1:0] port_pdata_valid;
  pdata_t [PORTS-1:0] port_pdata;

  // port to slice pulls
  logic [PORTS-1:0] port_pull_valid;
  logic [PORTS-1:0] port_pull_ready;
  pull_t [PORTS-1:0] port_pull;
  logic [SLICES-1:0] slice_pull_valid;
  logic [SLICES-1:0] slice_pull_ready;
  pull_t [SLICES-1:0] slice_pull;

  // sideband
  logic [SLICES-1:0] slice_evt_valid;
  own_evt_t [SLICES-1:0] slice_evt;
  logic [PORTS-1:0][SLICES-1:0] ord_evt_valid;
  own_evt_t [PORTS-1:0][SLICES-1:0] ord_evt;
  logic [SLICES-1:0] slice_rel_valid;
  rel_req_t [SLICES-1:0] slice_rel;
  logic [PORTS-1:0][SLICES-1:0] ord_rel_valid;
  rel_req_t [PORTS-1:0][SLICES-1:0] ord_rel;
  logic [PORTS-1:0][SLICES-1:0] ord_rel_rsp_valid;
  rel_rsp_t [PORTS-1:0][SLICES-1:0] ord_rel_rsp;
  logic [SLICES-1:0][PORTS-1:0] slice_rel_rsp_valid;
  rel_rsp_t [SLICES-1:0][PORTS-1:0] slice_rel_rsp;
  logic [PORTS-1:0] ord_commit_valid;
  commit_t [PORTS-1:0] ord_commit;
  logic [SLICES-1:0][PORTS-1:0] slice_commit_valid;
  commit_t [SLICES-1:0][PORTS-1:0] slice_commit;
  ord_heads_t [PORTS-1:0] ord_heads;
  seq_t [SLICES-1:0][PORTS-1:0] slice_heads;

  bhm_xbar #(
      .PORTS (PORTS),
      .SLICES(SLICES)
  ) u_dut (
    .i_clk                (clk),
    .i_rst_n              (rst_n),
    .i_wline_valid        (wline_valid),
    .i_wline_slice        (wline_slice),
    .i_wline              (wline),
    .o_wline_credit       (wline_credit),
    .i_rline_valid        (rline_valid),
    .i_rline_slice        (rline_slice),
    .i_rline              (rline),
    .o_rline_credit       (rline_credit),
    .o_wq_valid           (wq_valid),
    .o_wq                 (wq),
    .i_wq_pop             (wq_pop),
    .o_rq_valid           (rq_valid),
    .o_rq                 (rq),
    .i_rq_pop             (rq_pop),
    .i_slice_wcpl_valid   (slice_wcpl_valid),
    .o_slice_wcpl_ready   (slice_wcpl_ready),
    .i_slice_wcpl         (slice_wcpl),
    .o_port_wcpl_valid    (port_wcpl_valid),
    .o_port_wcpl          (port_wcpl),
    .i_slice_place_valid   (slice_place_valid),
    .o_slice_place_ready   (slice_place_ready),
    .i_slice_place         (slice_place),
    .o_port_place_valid    (port_place_valid),
    .o_port_place          (port_place),
    .i_port_pull_valid    (port_pull_valid),
    .o_port_pull_ready    (port_pull_ready),
    .i_port_pull          (port_pull),
    .o_slice_pull_valid   (slice_pull_valid),
    .i_slice_pull_ready   (slice_pull_ready),
    .o_slice_pull         (slice_pull),
    .i_slice_pdata_valid  (slice_pdata_valid),
    .o_slice_pdata_ready  (slice_pdata_ready),
    .i_slice_pdata        (slice_pdata),
    .o_port_pdata_valid   (port_pdata_valid),
    .o_port_pdata         (port_pdata),
    .i_slice_evt_valid    (slice_evt_valid),
    .i_slice_evt          (slice_evt),
    .o_ord_evt_valid      (ord_evt_valid),
    .o_ord_evt            (ord_evt),
    .i_slice_rel_valid    (slice_rel_valid),
    .i_slice_rel          (slice_rel),
    .o_ord_rel_valid      (ord_rel_valid),
    .o_ord_rel            (ord_rel),
    .i_ord_rel_rsp_valid  (ord_rel_rsp_valid),
    .i_ord_rel_rsp        (ord_rel_rsp),
    .o_slice_rel_rsp_valid(slice_rel_rsp_valid),
    .o_slice_rel_rsp      (slice_rel_rsp),
    .i_ord_commit_valid   (ord_commit_valid),
    .i_ord_commit         (ord_commit),
    .o_slice_commit_valid (slice_commit_valid),
    .o_slice_commit       (slice_commit),
    .i_ord_heads          (ord_heads),
    .o_slice_heads        (slice_heads)
  );

  // run settings
  int mode;
  int cycles;
  int reset_at;
  int pct_send;
  int pct_pop;
  int pct_ready;
  int cycle;
  bit traffic_on;

  // expected items per route
  wline_t exp_wq[SLICES][PORTS][$];
  rline_t exp_rq[SLICES][PORTS][$];
  wcpl_t exp_wcpl[SLICES][PORTS][$];
  place_t exp_place[SLICES][PORTS][$];
  pdata_t exp_pdata[SLICES][PORTS][$];
  pull_t exp_pull[PORTS][SLICES][$];

  // port credit state
  int wcredit[PORTS][SLICES];
  int rcredit[PORTS][SLICES];

  // source counters and delivery statistics
  int item_count;
  int delivered;
  int delivered_from[SLICES];
  int pulls_from[PORTS];
  int wq_from[PORTS];
  int port_items;
  int pull_busy_cycles;
  int wq_pop_cycles;
  int drain_pops;
  int drain_first;
  int drain_last;
  int drain_checks;

  // sideband expectations, built from the inputs of the previous cycle
  logic [PORTS-1:0][SLICES-1:0] exp_evt_valid;
  own_evt_t [PORTS-1:0][SLICES-1:0] exp_evt;
  logic [PORTS-1:0][SLICES-1:0] exp_rel_valid;
  rel_req_t [PORTS-1:0][SLICES-1:0] exp_rel;
  logic [SLICES-1:0][PORTS-1:0] exp_rel_rsp_valid;
  rel_rsp_t [SLICES-1:0][PORTS-1:0] exp_rel_rsp;
  logic [SLICES-1:0][PORTS-1:0] exp_commit_valid;
  commit_t [SLICES-1:0][PORTS-1:0] exp_commit;
  seq_t [PORTS-1:0] exp_heads;
  bit sideband_armed;
  int sideband_checks;

  // slice queue pop enables
  logic [SLICES-1:0][PORTS-1:0] wq_pop_en;
  logic [SLICES-1:0][PORTS-1:0] rq_pop_en;

  assign wq_pop = wq_valid & wq_pop_en;
  assign rq_pop = rq_valid & rq_pop_en;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // a random line address in the given slice; flipping bits 1:0 moves the xor fold by the same amount
  function automatic line_addr_t addr_in_slice(int slice);
    line_addr_t addr;
    addr = {$urandom(), $urandom()};
    addr[SLICE_W-1:0] ^= slice_of(addr) ^ SLICE_W'(slice);
    return addr;
  endfunction

  function automatic int pick_slice(int port);
    case (mode)
      MODE_HOTSPOT: return 0;
      MODE_STREAM:  return port % SLICES;
      default:      return $urandom_range(SLICES - 1);
    endcase
  endfunction

  function automatic int pick_port(int slice);
    case (mode)
      MODE_HOTSPOT: return 0;
      MODE_STREAM:  return slice % PORTS;
      default:      return $urandom_range(PORTS - 1);
    endcase
  endfunction

  function automatic bit paired(int index);
    return mode != MODE_STREAM || index < STREAM_PAIRS;
  endfunction

  function automatic wcpl_t new_wcpl(int slice, int port);
    wcpl_t item;
    item.port = PORT_W'(port);
    item.seq  = {SLICE_W'(slice), 7'(item_count)};
    item.resp = axi_resp_e'($urandom_range(3));
    return item;
  endfunction

  function automatic place_t new_place(int slice, int port);
    place_t item;
    item.port   = PORT_W'(port);
    item.rd_idx = RD_IDX_W'(item_count);
    item.slice  = SLICE_W'(slice);
    item.trk    = trk_idx_t'($urandom());
    return item;
  endfunction

  function automatic pdata_t new_pdata(int slice, int port);
    pdata_t item;
    item.port      = PORT_W'(port);
    item.rd_idx    = RD_IDX_W'(item_count);
    item.refetch   = 1'($urandom());
    item.resp      = axi_resp_e'($urandom_range(3));
    item.poison    = {$urandom(), $urandom()};
    item.data      = random_line();
    item.data[1:0] = SLICE_W'(slice);
    return item;
  endfunction

  function automatic pull_t new_pull(int port, int slice);
    pull_t item;
    item.port   = PORT_W'(port);
    item.rd_idx = RD_IDX_W'($urandom());
    item.slice  = SLICE_W'(slice);
    item.trk    = trk_idx_t'(item_count);
    return item;
  endfunction

  function automatic wline_t new_wline(int port, int slice);
    wline_t item;
    item.port    = PORT_W'(port);
    item.addr    = addr_in_slice(slice);
    item.seq     = seq_t'(item_count);
    item.snoop   = 1'($urandom());
    item.poison  = 1'($urandom());
    item.timeout = timeout_t'($urandom());
    item.strb    = {$urandom(), $urandom()};
    item.data    = random_line();
    return item;
  endfunction

  function automatic rline_t new_rline(int port, int slice);
    rline_t item;
    item.port         = PORT_W'(port);
    item.addr         = addr_in_slice(slice);
    item.rd_idx       = RD_IDX_W'(item_count);
    item.snoop        = 1'($urandom());
    item.spec         = 1'($urandom());
    item.stale        = 1'($urandom());
    item.poison_fatal = 1'($urandom());
    item.timeout      = timeout_t'($urandom());
    return item;
  endfunction

  function automatic bit all_empty();
    for (int s = 0; s < SLICES; s++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (exp_wq[s][p].size() != 0 || exp_rq[s][p].size() != 0) return 0;
        if (exp_wcpl[s][p].size() != 0 || exp_place[s][p].size() != 0) return 0;
        if (exp_pdata[s][p].size() != 0 || exp_pull[p][s].size() != 0) return 0;
      end
    end
    return 1;
  endfunction

  task automatic clear_model();
    for (int s = 0; s < SLICES; s++) begin
      for (int p = 0; p < PORTS; p++) begin
        exp_wq[s][p].delete();
        exp_rq[s][p].delete();
        exp_wcpl[s][p].delete();
        exp_place[s][p].delete();
        exp_pdata[s][p].delete();
        exp_pull[p][s].delete();
        wcredit[p][s] = XQ_DEPTH;
        rcredit[p][s] = XQ_DEPTH;
      end
    end
    sideband_armed = 0;
  endtask

  task automatic idle_inputs();
    wline_valid       <= '0;
    rline_valid       <= '0;
    slice_wcpl_valid  <= '0;
    slice_place_valid  <= '0;
    slice_pdata_valid <= '0;
    port_pull_valid   <= '0;
    slice_pull_ready  <= '0;
    slice_evt_valid   <= '0;
    slice_rel_valid   <= '0;
    ord_rel_rsp_valid <= '0;
    ord_commit_valid  <= '0;
    wq_pop_en         <= '0;
    rq_pop_en         <= '0;
  endtask

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = MODE_RANDOM;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("send=%d", pct_send)) pct_send = 60;
    if (!$value$plusargs("pop=%d", pct_pop)) pct_pop = 60;
    if (!$value$plusargs("ready=%d", pct_ready)) pct_ready = 70;
    if (mode == MODE_STREAM || mode == MODE_HOTSPOT) begin
      pct_send  = 100;
      pct_pop   = 100;
      pct_ready = 100;
    end
    $display("tb_xbar: mode %0d cycles %0d reset_at %0d", mode, cycles, reset_at);
  end

  initial begin
    rst_n = 1'b0;
    traffic_on = 1'b0;
    cycle = 0;
    item_count = 0;
  end

  // main loop: check what happened in the cycle that ends, then drive the next one
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog expired");

    // reset at start and in mid-traffic: every queue and buffer is emptied
    if (cycle == 1 || (reset_at > 0 && cycle == reset_at)) begin
      rst_n <= 1'b0;
      traffic_on = 1'b0;
      idle_inputs();
    end else if (cycle == 4 || (reset_at > 0 && cycle == reset_at + 3)) begin
      if (wq_valid != '0 || rq_valid != '0 || port_wcpl_valid != '0 || port_place_valid != '0 ||
          port_pdata_valid != '0 || slice_pull_valid != '0 || ord_evt_valid != '0 ||
          ord_rel_valid != '0 || slice_rel_rsp_valid != '0 || slice_commit_valid != '0 ||
          wline_credit != '0 || rline_credit != '0) begin
        fail("valid output left high in reset");
      end
      clear_model();
      rst_n <= 1'b1;
    end else if (cycle == 5 || (reset_at > 0 && cycle == reset_at + 4)) begin
      traffic_on = 1'b1;
    end

    if (rst_n && traffic_on) begin
      // credits returned by the crossbar
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLICES; s++) begin
          if (wline_credit[p][s]) wcredit[p][s]++;
          if (rline_credit[p][s]) rcredit[p][s]++;
          if (wcredit[p][s] > XQ_DEPTH || rcredit[p][s] > XQ_DEPTH) fail("credit returned twice");
        end
      end

      // queue pops by the slices
      for (int s = 0; s < SLICES; s++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (wq_pop[s][p]) begin
            if (exp_wq[s][p].size() == 0) fail("write queue holds an item never sent");
            if (wq[s][p] !== exp_wq[s][p][0])
              fail($sformatf("write queue %0d/%0d out of order", s, p));
            void'(exp_wq[s][p].pop_front());
            delivered++;
            wq_from[p]++;
            wq_pop_cycles++;
            if (mode == MODE_DRAIN) begin
              if (drain_pops == 0) drain_first = cycle;
              drain_last = cycle;
              drain_pops++;
            end
          end
          if (rq_pop[s][p]) begin
            if (exp_rq[s][p].size() == 0) fail("read queue holds an item never sent");
            if (rq[s][p] !== exp_rq[s][p][0])
              fail($sformatf("read queue %0d/%0d out of order", s, p));
            void'(exp_rq[s][p].pop_front());
            delivered++;
          end
        end
      end

      // slice sources handed over
      for (int s = 0; s < SLICES; s++) begin
        if (slice_wcpl_valid[s] && slice_wcpl_ready[s]) begin
          exp_wcpl[s][slice_wcpl[s].port].push_back(slice_wcpl[s]);
        end
        if (slice_place_valid[s] && slice_place_ready[s]) begin
          exp_place[s][slice_place[s].port].push_back(slice_place[s]);
        end
        if (slice_pdata_valid[s] && slice_pdata_ready[s]) begin
          exp_pdata[s][slice_pdata[s].port].push_back(slice_pdata[s]);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (port_pull_valid[p] && port_pull_ready[p]) begin
          exp_pull[p][port_pull[p].slice].push_back(port_pull[p]);
        end
      end

      // port side deliveries
      port_items += $countones(
          port_wcpl_valid
      ) + $countones(
          port_place_valid
      ) + $countones(
          port_pdata_valid
      );
      for (int p = 0; p < PORTS; p++) begin
        if (port_wcpl_valid[p]) begin
          int s;
          s = int'(port_wcpl[p].seq[SEQ_W-1-:SLICE_W]);
          if (port_wcpl[p].port != PORT_W'(p)) fail("completion delivered to the wrong port");
          if (exp_wcpl[s][p].size() == 0) fail("completion delivered twice or never sent");
          if (port_wcpl[p] !== exp_wcpl[s][p][0]) fail("completion out of order");
          void'(exp_wcpl[s][p].pop_front());
          delivered++;
          delivered_from[s]++;
        end
        if (port_place_valid[p]) begin
          int s;
          s = int'(port_place[p].slice);
          if (port_place[p].port != PORT_W'(p)) fail("placement delivered to the wrong port");
          if (exp_place[s][p].size() == 0) fail("placement delivered twice or never sent");
          if (port_place[p] !== exp_place[s][p][0]) fail("placement out of order");
          void'(exp_place[s][p].pop_front());
          delivered++;
          delivered_from[s]++;
        end
        if (port_pdata_valid[p]) begin
          int s;
          s = int'(port_pdata[p].data[1:0]);
          if (port_pdata[p].port != PORT_W'(p)) fail("pulled data delivered to the wrong port");
          if (exp_pdata[s][p].size() == 0) fail("pulled data delivered twice or never sent");
          if (port_pdata[p] !== exp_pdata[s][p][0]) fail("pulled data out of order");
          void'(exp_pdata[s][p].pop_front());
          delivered++;
          delivered_from[s]++;
        end
      end

      // pulls taken by the slices
      for (int s = 0; s < SLICES; s++) begin
        if (slice_pull_valid[s] && slice_pull_ready[s]) begin
          int p;
          p = int'(slice_pull[s].port);
          if (slice_pull[s].slice != SLICE_W'(s)) fail("pull delivered to the wrong slice");
          if (exp_pull[p][s].size() == 0) fail("pull delivered twice or never sent");
          if (slice_pull[s] !== exp_pull[p][s][0]) fail("pull out of order");
          void'(exp_pull[p][s].pop_front());
          delivered++;
          pulls_from[p]++;
          pull_busy_cycles++;
        end
      end

      // uncontended routes take one cycle: at most the item handed over in this cycle is pending
      if (mode == MODE_STREAM) begin
        for (int s = 0; s < SLICES; s++) begin
          for (int p = 0; p < PORTS; p++) begin
            if (exp_wcpl[s][p].size() > 1 || exp_place[s][p].size() > 1 ||
                exp_pdata[s][p].size() > 1 || exp_pull[p][s].size() > 1) begin
              fail("route latency above one cycle");
            end
          end
        end
      end

      // a popped queue shows its next line in the following cycle, so a full backlog of one port
      // drains at the rate of each slice popping its queue every other cycle
      if (mode == MODE_DRAIN && cycle % DRAIN_PERIOD == DRAIN_PERIOD - 1) begin
        if (cycle < cycles) begin
          if (drain_pops != DRAIN_LINES) begin
            fail($sformatf("drain period popped %0d lines, not %0d", drain_pops, DRAIN_LINES));
          end
          if (drain_last - drain_first + 1 > DRAIN_BOUND) begin
            fail($sformatf("backlog of %0d lines took %0d cycles to drain", DRAIN_LINES,
                           drain_last - drain_first + 1));
          end
          drain_checks++;
        end
        drain_pops = 0;
      end

      // sideband: exactly one register stage, routed by port and slice
      if (sideband_armed) begin
        sideband_checks++;
        if (ord_evt_valid !== exp_evt_valid) fail("event valid misrouted");
        if (ord_rel_valid !== exp_rel_valid) fail("release request valid misrouted");
        if (slice_rel_rsp_valid !== exp_rel_rsp_valid) fail("release answer valid misrouted");
        if (slice_commit_valid !== exp_commit_valid) fail("commit valid misrouted");
        for (int p = 0; p < PORTS; p++) begin
          for (int s = 0; s < SLICES; s++) begin
            if (exp_evt_valid[p][s] && ord_evt[p][s] !== exp_evt[p][s]) fail("event payload");
            if (exp_rel_valid[p][s] && ord_rel[p][s] !== exp_rel[p][s]) fail("release payload");
            if (exp_rel_rsp_valid[s][p] && slice_rel_rsp[s][p] !== exp_rel_rsp[s][p]) begin
              fail("release answer payload");
            end
            if (exp_commit_valid[s][p] && slice_commit[s][p] !== exp_commit[s][p]) begin
              fail("commit payload");
            end
            if (slice_heads[s][p] !== exp_heads[p]) fail("heads not one cycle behind");
          end
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        exp_heads[p] = ord_heads[p].head;
        for (int s = 0; s < SLICES; s++) begin
          exp_evt_valid[p][s] = slice_evt_valid[s] && slice_evt[s].port == PORT_W'(p);
          exp_evt[p][s] = slice_evt[s];
          exp_rel_valid[p][s] = slice_rel_valid[s] && slice_rel[s].port == PORT_W'(p);
          exp_rel[p][s] = slice_rel[s];
          exp_rel_rsp_valid[s][p] = ord_rel_rsp_valid[p][s];
          exp_rel_rsp[s][p] = ord_rel_rsp[p][s];
          exp_commit_valid[s][p] = ord_commit_valid[p] && ord_commit[p].slice == SLICE_W'(s);
          exp_commit[s][p] = ord_commit[p];
        end
      end
      sideband_armed = 1;
    end

    // drive the next cycle
    if (rst_n && traffic_on) begin
      bit sending;
      sending = (cycle < cycles);

      // port requests within their credits
      for (int p = 0; p < PORTS; p++) begin
        int s;
        bit write_on;
        s = pick_slice(p);
        write_on = sending && paired(p) && chance(pct_send);
        if (mode == MODE_DRAIN) begin
          write_on = sending && p == 0 && cycle % DRAIN_PERIOD < DRAIN_FILL;
          for (int i = 0; i < SLICES; i++) begin
            if (wcredit[p][(cycle + i) % SLICES] > 0) begin
              s = (cycle + i) % SLICES;
              break;
            end
          end
        end
        if (write_on && wcredit[p][s] > 0) begin
          wline_t item;
          item = new_wline(p, s);
          item_count++;
          wcredit[p][s]--;
          exp_wq[s][p].push_back(item);
          wline_valid[p] <= 1'b1;
          wline_slice[p] <= SLICE_SEL_W'(s);
          wline[p]       <= item;
        end else begin
          wline_valid[p] <= 1'b0;
        end
        s = pick_slice(p);
        if (sending && mode != MODE_DRAIN && paired(p) && chance(pct_send) &&
            rcredit[p][s] > 0) begin
          rline_t item;
          item = new_rline(p, s);
          item_count++;
          rcredit[p][s]--;
          exp_rq[s][p].push_back(item);
          rline_valid[p] <= 1'b1;
          rline_slice[p] <= SLICE_SEL_W'(s);
          rline[p]       <= item;
        end else begin
          rline_valid[p] <= 1'b0;
        end
      end

      // slice pops. in drain mode a slice picks one shown head per cycle, as its admission does,
      // and pops it in the next cycle, so a queue is not picked in the cycle of its own pop
      for (int s = 0; s < SLICES; s++) begin
        if (mode == MODE_DRAIN) begin
          wq_pop_en[s] <= '0;
          rq_pop_en[s] <= '0;
          if (cycle % DRAIN_PERIOD >= DRAIN_FILL || cycle >= cycles) begin
            for (int i = 0; i < PORTS; i++) begin
              int p;
              p = (cycle + i) % PORTS;
              if (wq_valid[s][p] && !wq_pop[s][p]) begin
                wq_pop_en[s][p] <= 1'b1;
                break;
              end
            end
          end
        end else begin
          for (int p = 0; p < PORTS; p++) begin
            wq_pop_en[s][p] <= chance(pct_pop);
            rq_pop_en[s][p] <= chance(pct_pop);
          end
        end
      end

      // slice sources hold their item until it is taken
      for (int s = 0; s < SLICES; s++) begin
        if (!slice_wcpl_valid[s] || slice_wcpl_ready[s]) begin
          slice_wcpl_valid[s] <= sending && paired(s) && chance(pct_send);
          slice_wcpl[s] <= new_wcpl(s, pick_port(s));
          item_count++;
        end
        if (!slice_place_valid[s] || slice_place_ready[s]) begin
          slice_place_valid[s] <= sending && paired(s) && chance(pct_send);
          slice_place[s] <= new_place(s, pick_port(s));
          item_count++;
        end
        if (!slice_pdata_valid[s] || slice_pdata_ready[s]) begin
          slice_pdata_valid[s] <= sending && paired(s) && chance(pct_send);
          slice_pdata[s] <= new_pdata(s, pick_port(s));
          item_count++;
        end
        slice_pull_ready[s] <= chance(pct_ready);
      end

      // port pulls
      for (int p = 0; p < PORTS; p++) begin
        if (!port_pull_valid[p] || port_pull_ready[p]) begin
          port_pull_valid[p] <= sending && paired(p) && chance(pct_send);
          port_pull[p] <= new_pull(p, pick_slice(p));
          item_count++;
        end
      end

      // sideband traffic, random every cycle
      for (int s = 0; s < SLICES; s++) begin
        own_evt_t evt;
        rel_req_t rel;
        evt = own_evt_t'($bits(own_evt_t)'({$urandom(), $urandom()}));
        rel = rel_req_t'($bits(rel_req_t)'({$urandom(), $urandom()}));
        evt.port = PORT_W'(int'(evt.port) % PORTS);
        rel.port = PORT_W'(int'(rel.port) % PORTS);
        slice_evt_valid[s] <= chance(50);
        slice_evt[s] <= evt;
        slice_rel_valid[s] <= chance(30);
        slice_rel[s] <= rel;
      end
      for (int p = 0; p < PORTS; p++) begin
        commit_t commit;
        ord_commit_valid[p] <= chance(50);
        commit = commit_t'($bits(commit_t)'($urandom()));
        commit.slice = SLICE_W'(int'(commit.slice) % SLICES);
        ord_commit[p] <= commit;
        ord_heads[p] <= ord_heads_t'($bits(ord_heads_t)'({$urandom(), $urandom(), $urandom()}));
        for (int s = 0; s < SLICES; s++) begin
          ord_rel_rsp_valid[p][s] <= chance(30);
          ord_rel_rsp[p][s] <= rel_rsp_t'($bits(rel_rsp_t)'($urandom()));
        end
      end
    end

    // end of run: every item delivered, then the pattern checks
    if (rst_n && traffic_on && cycle > cycles + 200) begin
      if (!all_empty()) fail("items left in flight after the drain period");
      if (delivered < 1000) fail($sformatf("only %0d items delivered", delivered));
      if (sideband_checks < 1000) fail("sideband checked too rarely");
      for (int s = 0; s < SLICES; s++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (wcredit[p][s] != XQ_DEPTH || rcredit[p][s] != XQ_DEPTH) fail("credit not returned");
        end
      end
      if (mode == MODE_HOTSPOT) begin
        // every slice sends to port 0 and every port pulls from slice 0: each source must get at
        // least four fifths of an even share
        int total;
        total = 0;
        for (int s = 0; s < SLICES; s++) total += delivered_from[s];
        for (int s = 0; s < SLICES; s++) begin
          $display("slice %0d delivered %0d of %0d to port 0", s, delivered_from[s], total);
          if (delivered_from[s] * 5 * SLICES < total * 4) begin
            fail("unfair slice arbitration at a port");
          end
        end
        total = 0;
        for (int p = 0; p < PORTS; p++) total += pulls_from[p];
        for (int p = 0; p < PORTS; p++) begin
          $display("port %0d pulled %0d of %0d from slice 0", p, pulls_from[p], total);
          if (pulls_from[p] * 5 * PORTS < total * 4) fail("unfair port arbitration at a slice");
        end
      end
      if (mode == MODE_DRAIN) begin
        $display("%0d backlogs of %0d lines drained within %0d cycles", drain_checks, DRAIN_LINES,
                 DRAIN_BOUND);
        if (drain_checks < 100) fail("too few drain periods checked");
      end
      if (mode == MODE_STREAM) begin
        // disjoint routes with no backpressure move one item per cycle on every path
        $display("port items %0d, pulls %0d, write pops %0d over %0d cycles", port_items,
                 pull_busy_cycles, wq_pop_cycles, cycles);
        if (port_items * 100 < cycles * 3 * STREAM_PAIRS * 90) begin
          fail("response paths below line rate");
        end
        if (pull_busy_cycles * 100 < cycles * STREAM_PAIRS * 90) fail("pull path below line rate");
        if (wq_pop_cycles * 100 < cycles * STREAM_PAIRS * 90) fail("write queues below line rate");
      end
      $display("delivered %0d items, %0d sideband cycles checked", delivered, sideband_checks);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
