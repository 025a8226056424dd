module bhm_trk_quota
  import bhm_pkg::*;
#(
    parameter int TOTAL = NUM_RD_TRK,
    parameter int RESERVE = RD_TRK_RSV,
    parameter int CAP = RD_TRK_CAP
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker taken and returned in this cycle
    input logic              i_take,
    input logic [PORT_W-1:0] i_take_port,
    input logic              i_give,
    input logic [PORT_W-1:0] i_give_port,
    input logic              i_avail,

    output logic [NUM_PORTS-1:0] o_can
);

  localparam int TCNT_W = 8;
  localparam int TRY_W = $clog2(NUM_PORTS + 1);

  logic [TCNT_W-1:0] count_r[NUM_PORTS];
  logic [TCNT_W-1:0] count_nxt[NUM_PORTS];
  logic [TCNT_W-1:0] others_r[NUM_PORTS];
  logic [TCNT_W-1:0] others_nxt[NUM_PORTS];
  logic [TCNT_W-1:0] free_r;
  logic [TCNT_W-1:0] free_nxt;
  logic [NUM_PORTS-1:0] below_r;
  logic [NUM_PORTS-1:0] within_r;
  logic [NUM_PORTS-1:0] can_nxt;
  logic [NUM_PORTS-1:0] can_try[NUM_PORTS+1];

  // the free count and the reserve owed to the other ports move by at most one a cycle, so the
  // admission test is one step and one compare from the registers. the returned tracker comes
  // late from the free pick of the table, so the test is worked out for every possible return
  // and the return only selects among the results
  always_comb begin
    logic [NUM_PORTS-1:0] take;
    logic [NUM_PORTS-1:0] give;
    logic [NUM_PORTS-1:0] owe_less;
    logic [NUM_PORTS-1:0] owe_more;
    logic [TCNT_W-1:0] free_try;
    logic [TCNT_W-1:0] count_try;
    logic [TCNT_W-1:0] others_try;
    for (int p = 0; p < NUM_PORTS; p++) begin
      take[p] = i_take && i_take_port == PORT_W'(p);
      give[p] = i_give && i_give_port == PORT_W'(p);
    end

    // outcome with no return, then with a return by each port
    for (int g = 0; g <= NUM_PORTS; g++) begin
      free_try = free_r - TCNT_W'(i_take) + TCNT_W'(g < NUM_PORTS);
      for (int p = 0; p < NUM_PORTS; p++) begin
        owe_less[p] = take[p] && g != p && below_r[p];
        owe_more[p] = g == p && !take[p] && within_r[p];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [NUM_PORTS-1:0] other;
        other = ~(NUM_PORTS'(1) << p);
        count_try = count_r[p] + TCNT_W'(take[p]) - TCNT_W'(g == p);
        others_try = others_r[p] + TCNT_W'((owe_more & other) != '0) -
                     TCNT_W'((owe_less & other) != '0);
        can_try[g][p] = count_try < TCNT_W'(CAP) && free_try != '0 &&
                        (count_try < TCNT_W'(RESERVE) || free_try > others_try);
      end
    end
    can_nxt = i_give ? can_try[TRY_W'(i_give_port)] : can_try[NUM_PORTS];

    for (int p = 0; p < NUM_PORTS; p++) begin
      owe_less[p]  = take[p] && !give[p] && below_r[p];
      owe_more[p]  = give[p] && !take[p] && within_r[p];
      count_nxt[p] = count_r[p] + TCNT_W'(take[p]) - TCNT_W'(give[p]);
    end
    free_nxt = free_r - TCNT_W'(i_take) + TCNT_W'(i_give);
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_PORTS-1:0] other;
      other = ~(NUM_PORTS'(1) << p);
      others_nxt[p] = others_r[p] + TCNT_W'((owe_more & other) != '0) -
                      TCNT_W'((owe_less & other) != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        count_r[p]  <= '0;
        others_r[p] <= TCNT_W'((NUM_PORTS - 1) * RESERVE);
      end
      free_r   <= TCNT_W'(TOTAL);
      below_r  <= {NUM_PORTS{RESERVE > 0}};
      within_r <= '1;
      o_can    <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        count_r[p]  <= count_nxt[p];
        others_r[p] <= others_nxt[p];
        below_r[p]  <= count_nxt[p] < TCNT_W'(RESERVE);
        within_r[p] <= count_nxt[p] <= TCNT_W'(RESERVE);
      end
      free_r <= free_nxt;
      o_can  <= can_nxt & {NUM_PORTS{i_avail}};
    end
  end

`ifndef SYNTHESIS
  logic [TCNT_W-1:0] used_sum;
  logic [TCNT_W-1:0] owed_sum [NUM_PORTS];

  always_comb begin
    used_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      used_sum    = used_sum + count_r[p];
      owed_sum[p] = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != p && count_r[q] < TCNT_W'(RESERVE)) begin
          owed_sum[p] = owed_sum[p] + TCNT_W'(RESERVE) - count_r[q];
        end
      end
    end
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r + used_sum == TCNT_W'(TOTAL))
  else $error("free tracker count lost");
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_owed
    a_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) others_r[p] == owed_sum[p])
    else $error("reserve count of the other ports lost");
  end
  logic [NUM_PORTS-1:0] can_direct;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      can_direct[p] = count_nxt[p] < TCNT_W'(CAP) && free_nxt != '0 &&
                      (count_nxt[p] < TCNT_W'(RESERVE) || free_nxt > others_nxt[p]);
    end
  end

  a_can_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) can_nxt == can_direct)
  else $error("admission test selected for the wrong return");
  a_give_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_give |-> count_r[i_give_port] != '0)
  else $error("tracker returned by a port that holds none");
`endif

endmodule
