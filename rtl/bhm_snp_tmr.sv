module bhm_snp_tmr
  import bhm_pkg::*;
#(
    parameter  int ENTRIES = NUM_TRK,
    parameter  int SCAN_W  = 16,
    parameter  int STAMP_W = 12,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // table state
    input logic [ENTRIES-1:0]            i_live,
    input logic [ENTRIES-1:0]            i_quar,
    input logic [ENTRIES-1:0]            i_owed,
    input logic [ENTRIES-1:0][GEN_W-1:0] i_gen,
    input logic                          i_timer_room,

    // snoop handshake
    input logic     i_handshake,
    input trk_idx_t i_hs_trk,
    input timeout_t i_hs_timeout,

    // timer picks, read from the table one cycle ahead of their decode
    output trk_idx_t                 o_pick_trk,
    output logic     [    GEN_W-1:0] o_pick_gen,
    output logic                     o_t2_valid,
    output trk_idx_t                 o_t2_trk,
    output logic                     o_t2_owed,
    output logic     [    GEN_W-1:0] o_t2_gen,
    output logic     [  STAMP_W-1:0] o_now,

    // quarantine end picks
    input  logic     i_q_retry,
    output logic     o_q_valid,
    output trk_idx_t o_q_trk
);

  localparam int SCAN_GROUPS = (ENTRIES + SCAN_W - 1) / SCAN_W;
  localparam int GROUP_W = $clog2(SCAN_GROUPS);
  localparam int LANE_W = $clog2(SCAN_W);

  // a quarantine end is matched at the response bound and applied two cycles later, one cycle
  // after the decode of a response or data beat that arrived at the bound
  localparam int QUAR_END = RESP_BOUND;

  logic     [ ENTRIES-1:0][STAMP_W-1:0] tmo_end_r;
  logic     [ ENTRIES-1:0][STAMP_W-1:0] quar_end_r;
  logic     [ STAMP_W-1:0]              now_r;
  logic     [ STAMP_W-1:0]              tmo_end;
  logic     [ STAMP_W-1:0]              quar_end;

  // scan and pick
  logic     [ GROUP_W-1:0]              scan_group_r;
  logic     [  SCAN_W-1:0]              scan_timeout;
  logic     [  SCAN_W-1:0]              scan_quar;
  logic     [  SCAN_W-1:0]              scan_owed;
  logic     [  SCAN_W-1:0][  GEN_W-1:0] scan_gen;
  logic     [  SCAN_W-1:0]              pick_timeout_r;
  logic     [  SCAN_W-1:0]              pick_owed_r;
  logic     [  SCAN_W-1:0][  GEN_W-1:0] pick_gen_r;
  logic     [ GROUP_W-1:0]              pick_group_r;
  logic     [  SCAN_W-1:0]              pick_hit;
  logic     [  SCAN_W-1:0]              pick_sel;
  logic     [  SCAN_W-1:0]              pick_onehot;
  logic     [  LANE_W-1:0]              pick_lane;
  logic                                 pick_load;
  trk_idx_t                             t_in_idx;
  logic     [   GEN_W-1:0]              t2_gen_r;
  logic                                 t2_valid_r;
  trk_idx_t                             t2_trk_r;
  logic                                 t2_owed_r;

  // quarantine ends
  logic     [ ENTRIES-1:0]              end_due_r;
  logic     [ ENTRIES-1:0]              end_cand;
  logic     [ ENTRIES-1:0]              end_sel;
  logic                                 cand_any;
  logic     [   IDX_W-1:0]              cand_idx;
  logic                                 q_valid_r;
  trk_idx_t                             q_trk_r;

  // end stamps

  assign tmo_end  = now_r + STAMP_W'(i_hs_timeout);
  assign quar_end = now_r + STAMP_W'(QUAR_END);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (i_handshake && (32'(i_hs_trk) == i)) begin
        tmo_end_r[i]  <= tmo_end;
        quar_end_r[i] <= quar_end;
      end
    end
  end

  // scan stage: one group against its ends. an end has passed while the cycle count is less
  // than half the count range past it
  always_comb begin
    logic [STAMP_W-1:0] past_tmo;
    logic [STAMP_W-1:0] past_quar;
    int idx;
    for (int lane = 0; lane < SCAN_W; lane++) begin
      idx                = int'(scan_group_r) * SCAN_W + lane;
      past_tmo           = '0;
      past_quar          = '0;
      scan_timeout[lane] = 1'b0;
      scan_quar[lane]    = 1'b0;
      scan_owed[lane]    = 1'b0;
      scan_gen[lane]     = '0;
      if (idx < ENTRIES) begin
        past_tmo = now_r - tmo_end_r[idx];
        past_quar = now_r - quar_end_r[idx];
        scan_timeout[lane] = i_live[idx] && !i_quar[idx] && !past_tmo[STAMP_W-1];
        scan_quar[lane] = i_quar[idx] && !past_quar[STAMP_W-1];
        scan_owed[lane] = i_owed[idx] && i_timer_room;
        scan_gen[lane] = i_gen[idx];
      end
    end
  end

  // pick stage: serves the found entries of one group one per cycle, declarations first, and
  // takes the next group when it picks its last one. entries that wait for queue room are not
  // found, so a full queue cannot hold the scan on one group
  assign pick_hit    = pick_timeout_r | pick_owed_r;
  assign pick_sel    = (pick_timeout_r != '0) ? pick_timeout_r : pick_hit;
  assign pick_onehot = pick_sel & ~(pick_sel - 1'b1);
  assign pick_load   = ((pick_hit & ~pick_onehot) == '0);

  always_comb begin
    pick_lane = '0;
    for (int lane = 0; lane < SCAN_W; lane++) begin
      if (pick_onehot[lane]) pick_lane = LANE_W'(lane);
    end
  end

  assign t_in_idx = TRK_W'(int'(pick_group_r) * SCAN_W + int'(pick_lane));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r          <= '0;
      scan_group_r   <= '0;
      pick_timeout_r <= '0;
      pick_owed_r    <= '0;
      t2_valid_r     <= 1'b0;
    end else begin
      now_r      <= now_r + 1'b1;
      t2_valid_r <= (pick_hit != '0);
      if (pick_load) begin
        pick_timeout_r <= scan_timeout;
        pick_owed_r    <= scan_owed;
        scan_group_r   <= (scan_group_r == GROUP_W'(SCAN_GROUPS - 1)) ? '0 : scan_group_r + 1'b1;
      end else begin
        pick_timeout_r <= pick_timeout_r & ~pick_onehot;
        pick_owed_r    <= pick_owed_r & ~pick_onehot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_gen_r   <= scan_gen;
      pick_group_r <= scan_group_r;
    end
    t2_trk_r  <= t_in_idx;
    t2_owed_r <= pick_owed_r[pick_lane];
    t2_gen_r  <= pick_gen_r[pick_lane];
  end

  assign o_pick_trk = t_in_idx;
  assign o_pick_gen = pick_gen_r[pick_lane];
  assign o_t2_valid = t2_valid_r;
  assign o_t2_trk   = t2_trk_r;
  assign o_t2_owed  = t2_owed_r;
  assign o_t2_gen   = t2_gen_r;
  assign o_now      = now_r;

  // quarantine ends. every end falls due at its own count, because a slice makes at most one
  // snoop handshake a cycle, and the scan marks any end it finds passed as a fallback. due ends
  // are picked lowest tracker first
  assign end_cand = end_due_r & i_quar;

  bhm_ord_first #(
      .WIDTH(ENTRIES)
  ) u_end_first (
      .i_vec(end_cand),
      .o_any(cand_any),
      .o_idx(cand_idx)
  );

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) end_sel[i] = cand_any && (32'(cand_idx) == i);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_due_r <= '0;
      q_valid_r <= 1'b0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        end_due_r[i] <= i_quar[i] && ((end_due_r[i] && !end_sel[i]) ||
                        (quar_end_r[i] == now_r) ||
                        (scan_quar[i%SCAN_W] && (i / SCAN_W == int'(scan_group_r))) ||
                        (i_q_retry && (32'(q_trk_r) == i)));
      end
      q_valid_r <= cand_any;
    end
  end

  always_ff @(posedge i_clk) begin
    q_trk_r <= TRK_W'(cand_idx) & {TRK_W{cand_any}};
  end

  assign o_q_valid = q_valid_r;
  assign o_q_trk   = q_trk_r;

`ifndef SYNTHESIS
  a_end_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(end_sel))
  else $error("more than one quarantine end picked");
  a_scan_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(scan_group_r) < SCAN_GROUPS)
  else $error("timer scan group out of range");
`endif

endmodule
