module bhm_fv_tb;

  localparam int STIM_W = 2048;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic        [STIM_W-1:0] stim;
  int unsigned              cycles;

  `FV_WRAPPER u_wrapper (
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
