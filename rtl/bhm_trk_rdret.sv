module bhm_trk_rdret
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter  int SLICE  = 0,
    parameter  int RD_TRK = NUM_RD_TRK,
    localparam int RI_W   = $clog2(RD_TRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read tracker fields
    input logic       [RD_TRK-1:0]               i_rrdy_pend,
    input logic       [RD_TRK-1:0]               i_ready,
    input logic       [RD_TRK-1:0]               i_stale,
    input logic       [RD_TRK-1:0]               i_poisoned,
    input logic       [RD_TRK-1:0]               i_poison_fatal,
    input axi_resp_e  [RD_TRK-1:0]               i_resp,
    input logic       [RD_TRK-1:0][  PORT_W-1:0] i_port,
    input logic       [RD_TRK-1:0][RD_IDX_W-1:0] i_rd_idx,
    input line_addr_t [RD_TRK-1:0]               i_key,

    // ready report and pull taken
    output logic            o_rrdy_load,
    output logic [RI_W-1:0] o_rrdy_pick,
    output logic            o_rrdy_fail,
    output logic            o_pull_take,
    output logic [RI_W-1:0] o_pull_trk,

    // read return
    output logic  o_rrdy_valid,
    input  logic  i_rrdy_ready,
    output rrdy_t o_rrdy,
    input  logic  i_pull_valid,
    output logic  o_pull_ready,
    input  pull_t i_pull,

    // pull answers to bhm_own
    output logic    o_pd_valid,
    output pd_cmd_t o_pd,
    input  logic    i_pd_credit,
    input  logic    i_rbuf_busy,

    // poison events
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_perf_refetch,
    output logic     o_busy
);

  // the one-hot grant is not needed where the index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RD_TRK-1:0] ry_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  RI_W-1:0] ry_pick;
  logic                   ry_pick_v;
  logic                   rrdy_load;
  axi_resp_e              rrdy_resp;
  logic                   rrdy_poison;
  logic                   pull_take;
  logic      [  RI_W-1:0] pull_r;
  logic                   pull_refetch;
  logic      [       1:0] pd_cred_r;
  logic                   pull_ready_r;
  logic                   err_push;
  logic                   err_full;
  logic                   err_empty;
  err_evt_t               err_in;

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_rrdy_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_rrdy_pend),
      .i_advance  (rrdy_load),
      .o_grant    (ry_grant),
      .o_grant_idx(ry_pick),
      .o_valid    (ry_pick_v)
  );

  always_comb begin
    rrdy_resp   = i_resp[ry_pick];
    rrdy_poison = i_poisoned[ry_pick] && i_resp[ry_pick] == RESP_OKAY;
    if (rrdy_poison && i_poison_fatal[ry_pick]) rrdy_resp = RESP_SLVERR;
  end

  assign rrdy_load = ry_pick_v && (!o_rrdy_valid || i_rrdy_ready) && !(rrdy_poison && err_full);
  assign err_push = rrdy_load && rrdy_poison;
  assign pull_take = i_pull_valid && o_pull_ready;
  assign pull_r = RI_W'(i_pull.trk);
  assign pull_refetch = i_stale[pull_r];

  assign o_rrdy_load = rrdy_load;
  assign o_rrdy_pick = ry_pick;
  assign o_rrdy_fail = rrdy_resp != RESP_OKAY;
  assign o_pull_take = pull_take;
  assign o_pull_trk = pull_r;

  // poisoned read data event
  always_comb begin
    err_in       = '0;
    err_in.code  = ERR_RPOISON;
    err_in.fatal = i_poison_fatal[ry_pick];
    err_in.src   = ESRC_SLICE;
    err_in.unit  = 2'(SLICE);
    err_in.addr  = {i_key[ry_pick], LINE_OFFSET_W'(0)};
  end

  bhm_fifo #(
      .WIDTH($bits(err_evt_t)),
      .DEPTH(4)
  ) u_err_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (err_push),
      .i_data (err_in),
      .o_full (err_full),
      .i_pop  (o_err_valid && i_err_ready),
      .o_data (o_err),
      .o_empty(err_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_err_valid = !err_empty;

  // ready report register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rrdy_valid <= 1'b0;
    end else begin
      if (rrdy_load) o_rrdy_valid <= 1'b1;
      else if (i_rrdy_ready) o_rrdy_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rrdy_load) begin
      o_rrdy.port   <= i_port[ry_pick];
      o_rrdy.rd_idx <= i_rd_idx[ry_pick];
      o_rrdy.slice  <= SLICE_W'(SLICE);
      o_rrdy.trk    <= trk_idx_t'(ry_pick);
      o_rrdy.resp   <= rrdy_resp;
    end
  end

  // pull answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pd_valid     <= 1'b0;
      o_perf_refetch <= 1'b0;
    end else begin
      o_pd_valid     <= pull_take;
      o_perf_refetch <= pull_take && pull_refetch;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pd.r       <= RD_TRK_W'(pull_r);
    o_pd.port    <= i_pull.port;
    o_pd.rd_idx  <= i_pull.rd_idx;
    o_pd.refetch <= pull_refetch;
  end

  // pull credits follow the answer slots in bhm_own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pd_cred_r    <= 2'(PD_SLOTS);
      pull_ready_r <= 1'b0;
    end else begin
      logic [1:0] cred;
      cred = pd_cred_r - 2'(pull_take) + 2'(i_pd_credit);
      pd_cred_r    <= cred;
      pull_ready_r <= cred != '0 && !i_rbuf_busy && !pull_take;
    end
  end

  assign o_pull_ready = pull_ready_r;
  assign o_busy = !err_empty || o_rrdy_valid || o_pd_valid;

`ifndef SYNTHESIS
  a_pull_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pull_take |-> i_pull.trk < trk_idx_t'(RD_TRK) && i_pull.slice == SLICE_W'(SLICE) && i_ready[pull_r] &&
                  i_pull.rd_idx == i_rd_idx[pull_r] && i_pull.port == i_port[pull_r])
  else $error("pull of a read that is not ready");
  a_rrdy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rrdy_valid && !i_rrdy_ready |=> o_rrdy_valid && $stable(
      o_rrdy
  ))
  else $error("ready notification changed while stalled");
  a_pd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_cred_r <= 2'(PD_SLOTS))
  else $error("pull credits out of range");
`endif

endmodule
