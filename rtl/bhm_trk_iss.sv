module bhm_trk_iss
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK,
    localparam int NT = RD_TRK + WR_TRK,
    localparam int IDX_W = $clog2(NT),
    localparam int RI_W = $clog2(RD_TRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // issue requests of the table
    input logic       [    NT-1:0] i_need_snp,
    input logic       [    NT-1:0] i_defer,
    input logic       [RD_TRK-1:0] i_need_mrd,
    input logic       [RD_TRK-1:0] i_need_rrf,
    input logic       [    NT-1:0] i_tok,
    input logic       [    NT-1:0] i_iwait,
    input logic       [    NT-1:0] i_snoop,
    input logic       [WR_TRK-1:0] i_full,
    input timeout_t   [    NT-1:0] i_tmo,
    input line_addr_t [    NT-1:0] i_keys,
    input logic       [RD_TRK-1:0] i_spec,

    // inbound snoop answered in stage two of the search port
    input logic          i_p2_insnp,
    input logic [NT-1:0] i_snp_match,

    // request activated in stage two of the request port
    input logic             i_s2_activate,
    input logic             i_s2_defer,
    input logic [IDX_W-1:0] i_s2_idx,
    input logic [   NT-1:0] i_s2_onehot,

    // memory read started by the table in this cycle
    input logic            i_mrd_fast,
    input logic [RI_W-1:0] i_mrd_fast_idx,

    // loads taken
    output logic [    NT-1:0] o_snp_sel,
    output logic              o_snp_fast,
    output logic              o_mrd_fast_ok,
    output logic [RD_TRK-1:0] o_mrd_sel,
    output logic [RD_TRK-1:0] o_rrf_sel,

    // snoop unit
    output logic     o_snp_valid,
    input  logic     i_snp_ready,
    output snp_req_t o_snp,

    // memory read
    output logic     o_mrd_valid,
    input  logic     i_mrd_ready,
    output mrd_req_t o_mrd,

    // refresh write of a read
    output logic     o_rrf_valid,
    input  logic     i_rrf_ready,
    output mwr_cmd_t o_rrf
);

  logic       [    NT-1:0] sn_grant;
  logic       [RD_TRK-1:0] mr_grant;
  logic       [RD_TRK-1:0] rf_grant;
  logic       [ IDX_W-1:0] sn_pick;
  logic                    sn_pick_v;
  logic       [  RI_W-1:0] mr_pick;
  logic                    mr_pick_v;
  logic       [  RI_W-1:0] rf_pick;
  logic                    rf_pick_v;
  logic                    snp_hold;
  logic                    snp_load;
  logic                    snp_fast;
  logic                    snp_go;
  logic       [ IDX_W-1:0] snp_sel;
  logic                    mrd_load;
  logic                    mrd_fast_ok;
  logic                    mrd_go;
  logic       [  RI_W-1:0] mrd_sel;
  logic                    rrf_load;
  logic       [    NT-1:0] snp_onehot;
  logic       [RD_TRK-1:0] mrd_fast_onehot;
  logic       [RD_TRK-1:0] mrd_onehot;
  line_addr_t              snp_addr;
  timeout_t                snp_tmo;
  logic                    snp_full;
  logic                    snp_spec;
  line_addr_t              mrd_addr;
  line_addr_t              rrf_addr;
  logic                    rrf_urgent;

  // line of the tracker that a one-hot pick selects
  function automatic line_addr_t key_of(logic [NT-1:0] pick, line_addr_t [NT-1:0] keys);
    line_addr_t key;
    key = '0;
    for (int i = 0; i < NT; i++) key |= pick[i] ? keys[i] : '0;
    return key;
  endfunction

  bhm_rr_arb #(
      .N(NT)
  ) u_snp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_need_snp & ~i_defer),
      .i_advance  (snp_load),
      .o_grant    (sn_grant),
      .o_grant_idx(sn_pick),
      .o_valid    (sn_pick_v)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_mrd_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_need_mrd),
      .i_advance  (mrd_load),
      .o_grant    (mr_grant),
      .o_grant_idx(mr_pick),
      .o_valid    (mr_pick_v)
  );

  bhm_rr_arb #(
      .N(RD_TRK)
  ) u_rrf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_need_rrf),
      .i_advance  (rrf_load),
      .o_grant    (rf_grant),
      .o_grant_idx(rf_pick),
      .o_valid    (rf_pick_v)
  );

  // output register loads
  // a snoop answered MISS in this cycle because its line's snoop has not gone out yet must not
  // go out in the same cycle as that answer
  assign snp_hold = i_p2_insnp && (sn_grant & i_snp_match & i_tok) != '0;
  assign snp_load = sn_pick_v && (!o_snp_valid || i_snp_ready) && !snp_hold;
  assign mrd_load = mr_pick_v && (!o_mrd_valid || i_mrd_ready);

  // an idle slice hands a new request straight to the output register, one cycle earlier
  assign snp_fast = i_s2_activate && i_snoop[i_s2_idx] && !i_s2_defer && !sn_pick_v &&
                    (!o_snp_valid || i_snp_ready) && !(i_p2_insnp && i_snp_match[i_s2_idx]);
  assign snp_go = snp_load || snp_fast;
  assign snp_sel = snp_fast ? i_s2_idx : sn_pick;
  assign mrd_fast_ok = !mr_pick_v && (!o_mrd_valid || i_mrd_ready);
  assign mrd_go = mrd_load || i_mrd_fast;
  assign mrd_sel = i_mrd_fast ? i_mrd_fast_idx : mr_pick;
  assign rrf_load = rf_pick_v && (!o_rrf_valid || i_rrf_ready);

  assign o_snp_sel = snp_load ? sn_grant : '0;
  assign o_snp_fast = snp_fast;
  assign o_mrd_fast_ok = mrd_fast_ok;
  assign o_mrd_sel = mrd_load ? mr_grant : '0;
  assign o_rrf_sel = rrf_load ? rf_grant : '0;

  // fields of the picked trackers, selected by the one-hot grants
  always_comb begin
    snp_onehot                      = snp_fast ? i_s2_onehot : sn_grant;
    mrd_fast_onehot                 = '0;
    mrd_fast_onehot[i_mrd_fast_idx] = 1'b1;
    mrd_onehot                      = i_mrd_fast ? mrd_fast_onehot : mr_grant;
    snp_addr                        = key_of(snp_onehot, i_keys);
    mrd_addr                        = key_of(NT'(mrd_onehot), i_keys);
    rrf_addr                        = key_of(NT'(rf_grant), i_keys);
    snp_tmo                         = '0;
    snp_full                        = 1'b0;
    snp_spec                        = 1'b0;
    rrf_urgent                      = 1'b0;
    for (int i = 0; i < NT; i++) snp_tmo |= snp_onehot[i] ? i_tmo[i] : '0;
    for (int w = 0; w < WR_TRK; w++) snp_full |= snp_onehot[RD_TRK+w] && i_full[w];
    for (int i = 0; i < RD_TRK; i++) begin
      snp_spec |= snp_onehot[i] && i_spec[i];
      rrf_urgent |= rf_grant[i] && i_iwait[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snp_valid <= 1'b0;
      o_mrd_valid <= 1'b0;
      o_rrf_valid <= 1'b0;
    end else begin
      if (snp_go) o_snp_valid <= 1'b1;
      else if (i_snp_ready) o_snp_valid <= 1'b0;
      if (mrd_go) o_mrd_valid <= 1'b1;
      else if (i_mrd_ready) o_mrd_valid <= 1'b0;
      if (rrf_load) o_rrf_valid <= 1'b1;
      else if (i_rrf_ready) o_rrf_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_go) begin
      o_snp.trk <= trk_idx_t'(snp_sel);
      o_snp.kind <= (snp_sel < IDX_W'(RD_TRK)) ? SNP_SR : snp_full ? SNP_SI : SNP_SRI;
      o_snp.addr <= snp_addr;
      o_snp.timeout <= snp_tmo;
      o_snp.spec <= snp_spec;
    end
    if (mrd_go) begin
      o_mrd.trk  <= trk_idx_t'(mrd_sel);
      o_mrd.addr <= mrd_addr;
    end
    if (rrf_load) begin
      o_rrf.trk    <= trk_idx_t'(rf_pick);
      o_rrf.src    <= MSRC_RBUF;
      o_rrf.kind   <= MWR_REFRESH;
      o_rrf.urgent <= rrf_urgent;
      o_rrf.full   <= 1'b1;
      o_rrf.held   <= 1'b0;
      o_rrf.poison <= 1'b0;
      o_rrf.addr   <= rrf_addr;
    end
  end

`ifndef SYNTHESIS
  a_snp_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_go |-> $onehot(snp_onehot))
  else $error("snoop fields selected from no tracker or from two");
  a_mrd_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrd_go |-> $onehot(mrd_onehot))
  else $error("memory read fields selected from no tracker or from two");
  a_snp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp
  ))
  else $error("snoop request changed while stalled");
  a_mrd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mrd_valid && !i_mrd_ready |=> o_mrd_valid && $stable(
      o_mrd
  ))
  else $error("memory read changed while stalled");
`endif

endmodule
