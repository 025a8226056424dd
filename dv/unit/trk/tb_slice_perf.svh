// refetch counter event against the refetch answers seen at the read return

int perf_refetch_count = 0;

always @(posedge clk) begin
  if (rst_n && perf.refetch) perf_refetch_count++;
end

task automatic t_perf_refetch();
  line_addr_t a;
  int t;

  // reads fetching from a slow memory, each marked stale by an INVALIDATE and a store
  mem_rlat = 120;
  for (int k = 0; k < 3; k++) begin
    a = line_of(20 + k);
    put_read(k, a);
    while (!last_cresp_cyc.exists(a)) @(posedge clk);
    wait_cycles(3);
    agent_snoop(a, ISNP_INVALIDATE);
    t = last_tag(a);
    wait_until_answered(t, 100);
    cpu_store(a);
  end
  drain(4000);
  mem_rlat = 40;
  if (refetch_count != 3) fail("an invalidated read was not fetched again");

  // random traffic with agents on the lines
  t_random();

  // the counter event is registered once more in the slice
  wait_cycles(4);
  $display("refetch answers %0d, refetch counter events %0d", refetch_count, perf_refetch_count);
  if (perf_refetch_count != refetch_count) fail("refetch counter events differ from the refetch answers");
endtask

// read line rate of one slice read by four ports: distinct lines that miss everywhere, every
// snoop answered MISS after 40 cycles, memory data 160 cycles after AR, pulls taken at once. The
// slice must answer the share of four ports at 0.76 lines per cycle each, spread over four slices
task automatic t_read_rate();
  localparam int WARMUP = 1000;
  localparam int WINDOW = 6000;
  localparam int QUEUED = 8;
  int next_line;
  int t_end;
  int done0;
  int done1;
  real rate;
  snp_lat_min = 40;
  snp_lat_max = 40;
  mem_rlat = 160;
  next_line = 0;
  done0 = -1;
  t_end = cyc + WARMUP + WINDOW;
  while (cyc < t_end) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rq_q[p].size() < QUEUED && rd_tail[p] - rd_done_port[p] < RD_LINES / 2) begin
        put_read(p, line_of(5000 + next_line));
        next_line++;
      end
    end
    if (cyc == t_end - WINDOW) done0 = rd_done_count;
  end
  done1 = rd_done_count;
  rate = real'(done1 - done0) / real'(WINDOW);
  $display("read lines answered %0d in %0d cycles: %0.3f lines per cycle", done1 - done0, WINDOW,
           rate);
  if (rate < 0.76) fail("slice read rate below target");
  drain(4000);
endtask
