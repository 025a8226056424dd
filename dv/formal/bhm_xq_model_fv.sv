module bhm_xq_model_fv #(
    parameter int SLICES = 4,
    parameter int DEPTH = 4,
    localparam int CREDIT_W = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [ SLICES-1:0]     i_arrive,
    input  logic [ SLICES-1:0]     i_pop_try,
    input  logic [ SLICES-1:0]     i_credit_try,
    input  logic [ SLICES-1:0][31:0] i_port_credit,
    output logic [ SLICES-1:0]     o_credit
);

  // crossbar queue of each slice: any pop delay, and any delay from a pop to its credit
  logic [SLICES-1:0][CREDIT_W-1:0] queued_r;
  logic [SLICES-1:0][CREDIT_W-1:0] owed_r;
  logic [SLICES-1:0]               pop;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign pop[s]      = i_pop_try[s] && queued_r[s] != '0;
    assign o_credit[s] = i_credit_try[s] && owed_r[s] != '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        queued_r[s] <= '0;
        owed_r[s]   <= '0;
      end else begin
        queued_r[s] <= queued_r[s] + CREDIT_W'(i_arrive[s]) - CREDIT_W'(pop[s]);
        owed_r[s]   <= owed_r[s] + CREDIT_W'(pop[s]) - CREDIT_W'(o_credit[s]);
      end
    end

    // credits in the port, lines on the way, lines queued and credits on the way back
    logic [31:0] loop_sum;
    assign loop_sum = i_port_credit[s] + 32'(i_arrive[s]) + 32'(queued_r[s]) + 32'(owed_r[s]);

    // formal properties
    a_loop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_sum == 32'(DEPTH));
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_port_credit[s] <= 32'(DEPTH));
    a_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_arrive[s] || 32'(queued_r[s]) < 32'(DEPTH));

    if (s == 0) begin : g_cover
      c_all_out :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_port_credit[s] == '0 && queued_r[s] == CREDIT_W'(DEPTH));
    end

`ifndef FORMAL
    // the same property as a concurrent assertion
    s_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arrive[s] |-> queued_r[s] < CREDIT_W'(DEPTH) || pop[s]);
`endif
  end

`ifndef FORMAL
  int unsigned lines_sent;

  always_ff @(posedge i_clk) lines_sent <= lines_sent + 32'($countones(i_arrive));

  final $display("%m: lines sent to the crossbar: %0d", lines_sent);
`endif

endmodule
