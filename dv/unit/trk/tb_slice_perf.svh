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
