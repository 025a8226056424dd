module tb_quota;
  import bhm_pkg::*;

  localparam int CYCLES = 40000;
  localparam int CONFIGS = 4;

  // tracker count, reserve and cap of each quota under test
  localparam int TOTAL[CONFIGS] = '{NUM_RD_TRK, NUM_WR_TRK, 16, 8};
  localparam int RESERVE[CONFIGS] = '{RD_TRK_RSV, WR_TRK_RSV, RD_TRK_RSV, WR_TRK_RSV};
  localparam int CAP[CONFIGS] = '{RD_TRK_CAP, WR_TRK_CAP, RD_TRK_CAP, WR_TRK_CAP};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  int   cyc = 0;
  int   errors = 0;
  logic done = 1'b0;

  always @(posedge clk) cyc <= cyc + 1;

  for (genvar c = 0; c < CONFIGS; c++) begin : g_cfg
    logic                 take;
    logic [   PORT_W-1:0] take_port;
    logic                 give;
    logic [   PORT_W-1:0] give_port;
    logic                 avail;
    logic [NUM_PORTS-1:0] can;

    bhm_trk_quota #(
        .TOTAL  (TOTAL[c]),
        .RESERVE(RESERVE[c]),
        .CAP    (CAP[c])
    ) u_quota (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_take     (take),
        .i_take_port(take_port),
        .i_give     (give),
        .i_give_port(give_port),
        .i_avail    (avail),
        .o_can      (can)
    );

    // reference counts and the admission rule of the specification
    int held[NUM_PORTS];
    logic [NUM_PORTS-1:0] expect_can;
    int hit_cap = 0;
    int hit_reserve = 0;
    int split = 0;
    int takes = 0;

    function automatic logic admits(int p);
      int free;
      int owed;
      free = TOTAL[c];
      owed = 0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        free -= held[q];
        if (q != p && held[q] < RESERVE[c]) owed += RESERVE[c] - held[q];
      end
      return held[p] < CAP[c] && free > 0 && (held[p] < RESERVE[c] || free > owed);
    endfunction

    // stimulus phases: one port greedy, all ports greedy, returns only
    initial begin
      take = 1'b0;
      take_port = '0;
      give = 1'b0;
      give_port = '0;
      avail = 1'b1;
      expect_can = '0;
      for (int p = 0; p < NUM_PORTS; p++) held[p] = 0;
      @(posedge rst_n);
      while (!done) begin
        int phase;
        int greedy;
        int take_pct;
        int give_pct;
        phase  = (cyc / 700) % 4;
        greedy = (cyc / 2800) % NUM_PORTS;
        case (phase)
          0: begin
            take_pct = 90;
            give_pct = 20;
          end
          1: begin
            take_pct = 70;
            give_pct = 60;
          end
          2: begin
            take_pct = 10;
            give_pct = 90;
          end
          default: begin
            take_pct = 95;
            give_pct = 45;
          end
        endcase

        @(negedge clk);
        if (can !== expect_can) begin
          errors++;
          if (errors < 10) begin
            $display("config %0d cycle %0d: admission %b, expected %b (held %0d %0d %0d %0d)", c,
                     cyc, can, expect_can, held[0], held[1], held[2], held[3]);
          end
        end
        if (can != '0 && can != '1) split++;

        // take through an admitted port, preferring the greedy one in phase zero
        take = 1'b0;
        if ($urandom_range(99) < take_pct) begin
          int p;
          p = (phase == 0 && can[greedy]) ? greedy : $urandom_range(NUM_PORTS - 1);
          if (can[p]) begin
            take = 1'b1;
            take_port = PORT_W'(p);
          end
        end

        // return a tracker of a port that holds one
        give = 1'b0;
        if ($urandom_range(99) < give_pct) begin
          int p;
          p = $urandom_range(NUM_PORTS - 1);
          if (held[p] > 0) begin
            give = 1'b1;
            give_port = PORT_W'(p);
          end
        end
        avail = $urandom_range(99) < 95;

        @(posedge clk);
        if (take) begin
          held[take_port]++;
          takes++;
        end
        if (give) held[give_port]--;
        for (int p = 0; p < NUM_PORTS; p++) begin
          expect_can[p] = admits(p) && avail;
          if (held[p] == CAP[c]) hit_cap++;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (held[p] >= RESERVE[c] && held[p] < CAP[c] && !admits(
                  p
              ) && admits(
                  (p + 1) % NUM_PORTS
              )) begin
            hit_reserve++;
          end
        end
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    done = 1'b1;
    repeat (2) @(posedge clk);

    // every quota must have met its cap, held back a port for the others' reserve and admitted
    // some ports but not others
    if (g_cfg[0].hit_cap == 0 || g_cfg[0].hit_reserve == 0 || g_cfg[0].split == 0) errors++;
    if (g_cfg[1].hit_cap == 0 || g_cfg[1].hit_reserve == 0 || g_cfg[1].split == 0) errors++;
    if (g_cfg[2].hit_reserve == 0 || g_cfg[2].split == 0) errors++;
    if (g_cfg[3].hit_reserve == 0 || g_cfg[3].split == 0) errors++;
    $display(
        "takes %0d %0d %0d %0d, cycles at a cap %0d %0d %0d %0d, held back for reserves %0d %0d %0d %0d",
        g_cfg[0].takes, g_cfg[1].takes, g_cfg[2].takes, g_cfg[3].takes, g_cfg[0].hit_cap,
        g_cfg[1].hit_cap, g_cfg[2].hit_cap, g_cfg[3].hit_cap, g_cfg[0].hit_reserve,
        g_cfg[1].hit_reserve, g_cfg[2].hit_reserve, g_cfg[3].hit_reserve);
    if (errors != 0) $display("TEST FAILED: %0d admission mismatches or missed cases", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
