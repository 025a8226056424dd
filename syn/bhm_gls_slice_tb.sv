`timescale 1ns / 1ps

// gate-level reset check of the synthesized reduced slice: every flop starts unknown, data inputs
// stay unknown, and every control output must be known from the first cycle after reset
module bhm_gls_slice_tb;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int CONTROL_W = 36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // control outputs
  logic [3:0] wq_pop;
  logic [3:0] rq_pop;
  logic wcpl_valid;
  logic place_valid;
  logic pull_ready;
  logic pdata_valid;
  logic evt_valid;
  logic rel_valid;
  logic osnp_valid;
  logic isnp_ready;
  logic iresp_valid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic err_valid;
  logic [11:0] perf;
  logic idle;

  always #0.87 clk = ~clk;

  bhm_slice u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wq_valid     (4'b0),
      .i_wq           ('x),
      .o_wq_pop       (wq_pop),
      .i_rq_valid     (4'b0),
      .i_rq           ('x),
      .o_rq_pop       (rq_pop),
      .o_wcpl_valid   (wcpl_valid),
      .i_wcpl_ready   (1'b1),
      .o_wcpl         (),
      .o_place_valid  (place_valid),
      .i_place_ready  (1'b1),
      .o_place        (),
      .i_pull_valid   (1'b0),
      .o_pull_ready   (pull_ready),
      .i_pull         ('x),
      .o_pdata_valid  (pdata_valid),
      .i_pdata_ready  (1'b1),
      .o_pdata        (),
      .o_evt_valid    (evt_valid),
      .o_evt          (),
      .o_rel_valid    (rel_valid),
      .o_rel          (),
      .i_rel_rsp_valid(4'b0),
      .i_rel_rsp      ('x),
      .i_commit_valid (4'b0),
      .i_commit       ('x),
      .i_heads        ('0),
      .o_osnp_valid   (osnp_valid),
      .i_osnp_ready   (1'b1),
      .o_osnp         (),
      .i_cresp_valid  (1'b0),
      .i_cresp        ('x),
      .i_sdata_valid  (1'b0),
      .i_sdata        ('x),
      .i_isnp_valid   (1'b0),
      .o_isnp_ready   (isnp_ready),
      .i_isnp         ('x),
      .o_iresp_valid  (iresp_valid),
      .o_iresp        (),
      .o_m_awvalid    (m_awvalid),
      .i_m_awready    (1'b1),
      .o_m_awid       (),
      .o_m_awaddr     (),
      .o_m_awlen      (),
      .o_m_awsize     (),
      .o_m_awburst    (),
      .o_m_wvalid     (m_wvalid),
      .i_m_wready     (1'b1),
      .o_m_wdata      (),
      .o_m_wstrb      (),
      .o_m_wlast      (),
      .o_m_wuser      (),
      .i_m_bvalid     (1'b0),
      .o_m_bready     (m_bready),
      .i_m_bid        ('x),
      .i_m_bresp      ('x),
      .o_m_arvalid    (m_arvalid),
      .i_m_arready    (1'b1),
      .o_m_arid       (),
      .o_m_araddr     (),
      .o_m_arlen      (),
      .o_m_arsize     (),
      .o_m_arburst    (),
      .i_m_rvalid     (1'b0),
      .o_m_rready     (m_rready),
      .i_m_rid        ('x),
      .i_m_rdata      ('x),
      .i_m_rresp      ('x),
      .i_m_rlast      ('x),
      .i_m_ruser      ('x),
      .o_err_valid    (err_valid),
      .i_err_ready    (1'b1),
      .o_err          (),
      .o_perf         (perf),
      .o_idle         (idle)
  );

  logic [CONTROL_W-1:0] control;
  assign control = {
    wq_pop,
    rq_pop,
    wcpl_valid,
    place_valid,
    pull_ready,
    pdata_valid,
    evt_valid,
    rel_valid,
    osnp_valid,
    isnp_ready,
    iresp_valid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    err_valid,
    perf,
    idle
  };

  function automatic int count_unknown(logic [CONTROL_W-1:0] value);
    int n = 0;
    for (int i = 0; i < CONTROL_W; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) n++;
    end
    return n;
  endfunction

  initial begin
    #0.1
$display(
        "control output bits unknown in reset: %0d of %0d", count_unknown(control), CONTROL_W
    );
    repeat (RESET_CYCLES) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (count_unknown(control) != 0) begin
        $display("TEST FAILED: %0d control output bits unknown %0d cycles after reset: %b",
                 count_unknown(control), cycle, control);
        $fatal(1);
      end
    end
    if (idle !== 1'b1) begin
      $display("TEST FAILED: slice not idle after reset");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
