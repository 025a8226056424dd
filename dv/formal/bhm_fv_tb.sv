module bhm_fv_tb;

  localparam int STIM_W = 2048;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic        [STIM_W-1:0] stim;
  int unsigned              cycles;

  // every wrapper at the sizes of its proofs, all driven by the same stimulus
  bhm_fifo_fv #(
      .DEPTH(3)
  ) u_fifo_d3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_fifo_fv #(
      .DEPTH(4)
  ) u_fifo_d4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_rr_arb_fv #(
      .N(3)
  ) u_rr_arb_n3 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_rr_arb_fv #(
      .N(4)
  ) u_rr_arb_n4 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_rr_arb_fv #(
      .N(16)
  ) u_rr_arb_n16 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_ord_first_fv u_ord_first (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_win_fv u_win (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_trk_quota_fv #(
      .READ(1'b0)
  ) u_trk_quota_wr (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_trk_quota_fv #(
      .READ(1'b1)
  ) u_trk_quota_rd (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_trk_quota_fv #(
      .TOTAL(12),
      .RESERVE(2),
      .CAP(5)
  ) u_trk_quota_small (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_credit_fv u_credit (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_rcredit_fv u_rcredit (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  bhm_own_isnp_fv u_own_isnp (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  always #5 clk = ~clk;

  // random stimulus, with a reset now and then
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    rst_n = 1'b0;
    stim  = '0;
    repeat (4) @(posedge clk);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      rst_n = $urandom_range(0, 2047) != 0;
      for (int w = 0; w < STIM_W / 32; w++) stim[w*32+:32] = $urandom;
    end
    @(negedge clk);
    $display("TEST PASSED %0d cycles", cycles);
    $finish;
  end

endmodule
