  // four ports stream 256-byte reads of distinct missing lines over eight IDs each
  task automatic t_perf_read();
    localparam int QUEUED = 5;
    localparam int IDS = 8;
    perf_sample_t start[NPORT];
    longint next_addr[NPORT];
    int next_id[NPORT];
    longint window = 6000;
    longint warm = 1000;
    longint t_start;
    longint snoops[3];
    longint answers[3];
    real lowest;
    for (int p = 0; p < NPORT; p++) begin
      next_addr[p] = COH_BASE + 64'h0100_0000 * (p + 1);
      next_id[p] = 0;
    end
    u_fabric.snp_latency = 40;
    u_fabric.snp_jitter = 0;
    mem_pressure(0, 0, 0, 0);
    port_pressure(0, 0, 0, 0, 0);
    snoops = u_fabric.osnp_count;
    answers = u_fabric.cresp_count;
    t_start = cycle;
    fork
      begin
        while (cycle < t_start + warm + window + 10) begin
          for (int p = 0; p < NPORT; p++)
            if (queued(p) < QUEUED) begin
              dev(p, mkreq(0, next_id[p], next_addr[p], 3, 6, 1, user_of(p, 0, 0, 0, 0)));
              next_id[p] = (next_id[p] + 1) % IDS;
              next_addr[p] += 256;
            end
          @(posedge clk);
        end
      end
      begin
        repeat (warm) @(posedge clk);
        perf_open(1'b1, start);
        repeat (window) @(posedge clk);
        lowest = perf_close(1'b1, start, window);
      end
    join
    wait_quiet();

    // every line misses everywhere, so the stream takes SRs answered MISS only
    for (int k = 0; k < 3; k++) begin
      snoops[k] = u_fabric.osnp_count[k] - snoops[k];
      answers[k] = u_fabric.cresp_count[k] - answers[k];
    end
    $display("snoops: %0d SR, %0d SRI, %0d SI; answers: %0d MISS, %0d CLEAN, %0d MODIFIED",
             snoops[SNP_SR], snoops[SNP_SRI], snoops[SNP_SI], answers[CRESP_MISS],
             answers[CRESP_CLEAN], answers[CRESP_MODIFIED]);
    if (snoops[SNP_SRI] + snoops[SNP_SI] != 0 || answers[CRESP_MISS] != snoops[SNP_SR])
      fail("the read stream took snoops other than SRs answered MISS");
    if (lowest < PERF_LINE_RATE) fail("read rate below 0.76 lines per cycle on at least one port");
    pass();
  endtask
