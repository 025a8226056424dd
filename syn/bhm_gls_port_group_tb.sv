`timescale 1ns / 1ps

// gate-level reset check of the synthesized port group: every flop starts unknown, data inputs
// stay unknown, and every control output must be known from the first cycle after reset
module bhm_gls_port_group_tb;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  // control outputs
  logic        awready;
  logic        wready;
  logic        bvalid;
  logic        arready;
  logic        rvalid;
  logic        wline_valid;
  logic        rline_valid;
  logic        pull_valid;
  logic [ 3:0] rel_rsp_valid;
  logic        commit_valid;
  logic        err_valid;
  logic [ 3:0] perf;
  logic        idle;
  logic [80:0] heads;

  always #0.87 clk = ~clk;

  bhm_port_group u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          ('0),
      .i_awvalid      (1'b0),
      .o_awready      (awready),
      .i_awid         ('x),
      .i_awaddr       ('x),
      .i_awlen        ('x),
      .i_awsize       ('x),
      .i_awburst      ('x),
      .i_awlock       ('x),
      .i_awuser       ('x),
      .i_wvalid       (1'b0),
      .o_wready       (wready),
      .i_wdata        ('x),
      .i_wstrb        ('x),
      .i_wlast        ('x),
      .o_bvalid       (bvalid),
      .i_bready       (1'b1),
      .o_bid          (),
      .o_bresp        (),
      .i_arvalid      (1'b0),
      .o_arready      (arready),
      .i_arid         ('x),
      .i_araddr       ('x),
      .i_arlen        ('x),
      .i_arsize       ('x),
      .i_arburst      ('x),
      .i_arlock       ('x),
      .i_aruser       ('x),
      .o_rvalid       (rvalid),
      .i_rready       (1'b1),
      .o_rid          (),
      .o_rdata        (),
      .o_rresp        (),
      .o_rlast        (),
      .o_ruser        (),
      .o_wline_valid  (wline_valid),
      .o_wline_slice  (),
      .o_wline        (),
      .i_wline_credit (4'b0),
      .o_rline_valid  (rline_valid),
      .o_rline_slice  (),
      .o_rline        (),
      .i_rline_credit (4'b0),
      .i_wcpl_valid   (1'b0),
      .i_wcpl         ('x),
      .i_place_valid  (1'b0),
      .i_place        ('x),
      .o_pull_valid   (pull_valid),
      .i_pull_ready   (1'b1),
      .o_pull         (),
      .i_pdata_valid  (1'b0),
      .i_pdata        ('x),
      .o_heads        (heads),
      .i_evt_valid    (4'b0),
      .i_evt          ('x),
      .i_rel_valid    (4'b0),
      .i_rel          ('x),
      .o_rel_rsp_valid(rel_rsp_valid),
      .o_rel_rsp      (),
      .o_commit_valid (commit_valid),
      .o_commit       (),
      .o_err_valid    (err_valid),
      .i_err_ready    (1'b1),
      .o_err          (),
      .o_perf         (perf),
      .o_idle         (idle)
  );

  logic [101:0] control;
  assign control = {
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    wline_valid,
    rline_valid,
    pull_valid,
    rel_rsp_valid,
    commit_valid,
    err_valid,
    perf,
    idle,
    heads
  };

  initial begin
    #0.1
$display(
        "control output bits unknown in reset: %0d of %0d", count_unknown(control), $bits(control)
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
      $display("TEST FAILED: port group not idle after reset");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  function automatic int count_unknown(logic [101:0] value);
    int n = 0;
    for (int i = 0; i < 102; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) n++;
    end
    return n;
  endfunction

endmodule
