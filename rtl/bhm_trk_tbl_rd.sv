module bhm_trk_tbl_rd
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

    // allocation
    input logic                  i_s0_new,
    input logic                  i_s0_new_wr,
    // the write fields of the allocation are taken by the table
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_alloc_t            i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [RI_W-1:0] i_nf_rd,

    // stage two of the request port
    input logic             i_s2_valid,
    input logic [IDX_W-1:0] i_s2_idx,
    input logic             i_s2_valid_new,
    input logic             i_s2_valid_rejoin,
    input logic             i_s2_repend,
    input logic             i_s2_activate,

    // table registers, and the activation of this cycle
    input trk_state_e [RD_TRK-1:0] i_state,
    input logic       [RD_TRK-1:0] i_tok,
    input logic       [RD_TRK-1:0] i_hov,
    input logic       [RD_TRK-1:0] i_passed,
    input logic       [RD_TRK-1:0] i_stale_set,
    input logic       [RD_TRK-1:0] i_act,
    input logic       [RD_TRK-1:0] i_act_mem,

    // snoop and memory results
    input  logic                    i_snp_rsp_valid,
    // snoop and memory data go to the buffers in bhm_own
    /* verilator lint_off UNUSEDSIGNAL */
    input  snp_rsp_t                i_snp_rsp,
    input  logic                    i_snp_issued_valid,
    input  trk_idx_t                i_snp_issued_trk,
    input  logic                    i_qend_valid,
    input  trk_idx_t                i_qend_trk,
    input  logic                    i_qend_late,
    input  logic                    i_mrd_rsp_valid,
    input  mrd_rsp_t                i_mrd_rsp,
    input  logic                    i_mwr_hs_valid,
    input  mwr_hs_t                 i_mwr_hs,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_mrd_poisoned,
    input  logic                    i_snp_poisoned,
    input  logic                    i_mrd_fast_ok,
    output logic                    o_mrd_fast,
    output logic     [    RI_W-1:0] o_mrd_fast_idx,
    output logic                    o_keep_valid,
    output logic     [RD_TRK_W-1:0] o_keep_r,

    // picks of the issue and read return units
    input logic [RD_TRK-1:0] i_rrdy_sel,
    input logic [RD_TRK-1:0] i_rrdy_fail,
    input logic [RD_TRK-1:0] i_pull_sel,
    input logic [RD_TRK-1:0] i_rj_sel,
    input logic [RD_TRK-1:0] i_mrd_sel,
    input logic [RD_TRK-1:0] i_rrf_sel,

    // state after the results and picks, and the reads that leave their line
    output trk_state_e [RD_TRK-1:0] o_state,
    output logic       [RD_TRK-1:0] o_leave,
    output trk_state_e [RD_TRK-1:0] o_leave_state,

    // fields
    output logic      [RD_TRK-1:0]               o_watch,
    output logic      [RD_TRK-1:0]               o_spec,
    output logic      [RD_TRK-1:0]               o_stale,
    output logic      [RD_TRK-1:0]               o_poisoned,
    output logic      [RD_TRK-1:0]               o_poison_fatal,
    output axi_resp_e [RD_TRK-1:0]               o_resp,
    output logic      [RD_TRK-1:0][RD_IDX_W-1:0] o_rd_idx,
    output logic      [RD_TRK-1:0]               o_need_mrd,
    output logic      [RD_TRK-1:0]               o_need_rrf,
    output logic      [RD_TRK-1:0]               o_rrdy_pend,
    output logic      [RD_TRK-1:0]               o_rejoin_pend
);

  logic [RD_TRK-1:0] spec_r, spec_nxt;
  logic [RD_TRK-1:0] pf_r, pf_nxt;
  logic [RD_TRK-1:0] watch_r, watch_nxt;
  logic [RD_TRK-1:0] stale_r, stale_nxt;
  logic [RD_TRK-1:0] early_r, early_nxt;
  logic [RD_TRK-1:0] mrd_out_r, mrd_out_ev, mrd_out_nxt;
  logic [RD_TRK-1:0] mdata_r, mdata_ev, mdata_nxt;
  logic [RD_TRK-1:0] mod_r, mod_ev, mod_nxt;
  logic [RD_TRK-1:0] rfr_r, rfr_ev, rfr_nxt;
  logic [RD_TRK-1:0] qdone_r, qdone_ev, qdone_nxt;
  logic [RD_TRK-1:0] qlate_r, qlate_nxt;
  logic [RD_TRK-1:0] poisoned_r, poisoned_ev, poisoned_nxt;
  logic [RD_TRK-1:0] drain_rejoin_r, drain_rejoin_nxt;
  logic [RD_TRK-1:0] need_mrd_r, need_mrd_ev, need_mrd_nxt;
  logic [RD_TRK-1:0] need_rrf_r, need_rrf_nxt;
  logic [RD_TRK-1:0] rrdy_pend_r, rrdy_pend_nxt;
  logic [RD_TRK-1:0] rejoin_pend_r, rejoin_pend_nxt;
  logic      [RD_IDX_W-1:0] rd_idx_r  [RD_TRK];
  logic      [RD_IDX_W-1:0] rd_idx_nxt[RD_TRK];
  axi_resp_e                resp_r    [RD_TRK];
  axi_resp_e                resp_ev   [RD_TRK];
  axi_resp_e                resp_nxt  [RD_TRK];

  // results and picks of every read
  always_comb begin
    logic handover;
    logic early_refetch;
    trk_state_e state;
    trk_state_e ho_state;

    spec_nxt         = spec_r;
    pf_nxt           = pf_r;
    watch_nxt        = watch_r;
    stale_nxt        = stale_r | i_stale_set;
    early_nxt        = early_r;
    mrd_out_ev       = mrd_out_r;
    mdata_ev         = mdata_r;
    mod_ev           = mod_r;
    rfr_ev           = rfr_r;
    qdone_ev         = qdone_r;
    qlate_nxt        = qlate_r;
    poisoned_ev      = poisoned_r;
    drain_rejoin_nxt = drain_rejoin_r;
    need_mrd_ev      = need_mrd_r;
    need_rrf_nxt     = need_rrf_r;
    rrdy_pend_nxt    = rrdy_pend_r;
    rejoin_pend_nxt  = rejoin_pend_r;
    rd_idx_nxt       = rd_idx_r;
    resp_ev          = resp_r;
    o_mrd_fast       = 1'b0;
    o_mrd_fast_idx   = '0;
    o_state          = i_state;
    o_leave          = '0;
    o_leave_state    = i_state;

    for (int i = 0; i < RD_TRK; i++) begin
      handover      = 1'b0;
      early_refetch = 1'b0;
      state         = i_state[i];
      ho_state      = i_state[i];

      // stage two of the request port
      if (i_s2_valid && i_s2_idx == IDX_W'(i)) begin
        if ((i_s2_valid_new || i_s2_valid_rejoin) && !i_s2_activate) state = TS_WAIT;
        if (i_s2_repend) rejoin_pend_nxt[i] = 1'b1;
      end

      // quarantine end from the snoop unit. it can come before the TIMEOUT result, and before a
      // LATE_MOD result that it announces, so the tracker leaves only once both have arrived
      if (i_qend_valid && i_qend_trk == trk_idx_t'(i)) begin
        qdone_ev[i]  = 1'b1;
        qlate_nxt[i] = i_qend_late;
      end

      // memory read data
      if (i_mrd_rsp_valid && i_mrd_rsp.trk == trk_idx_t'(i)) begin
        mrd_out_ev[i] = 1'b0;
        if (i_state[i] == TS_SNOOP && !mod_r[i]) begin
          mdata_ev[i]    = 1'b1;
          resp_ev[i]     = i_mrd_rsp.resp;
          poisoned_ev[i] = i_mrd_poisoned;
        end else if (i_state[i] == TS_MEMWAIT) begin
          mdata_ev[i]    = 1'b1;
          resp_ev[i]     = i_mrd_rsp.resp;
          poisoned_ev[i] = i_mrd_poisoned;
          if (i_tok[i] && !i_hov[i]) begin
            handover = 1'b1;
            ho_state = TS_READY;
          end else begin
            state            = TS_READY;
            rrdy_pend_nxt[i] = 1'b1;
          end
        end else if (i_state[i] == TS_DRAIN) begin
          if (drain_rejoin_r[i]) begin
            state              = TS_WAIT;
            rejoin_pend_nxt[i] = 1'b1;
          end else begin
            state = TS_DONE;
          end
        end
      end

      // the speculative memory read left with the snoop's handshake
      if (i_snp_issued_valid && i_snp_issued_trk == trk_idx_t'(i) && spec_r[i]) begin
        mrd_out_ev[i] = 1'b1;
      end

      // snoop results
      if (i_snp_rsp_valid && i_snp_rsp.trk == trk_idx_t'(i)) begin
        unique case (i_snp_rsp.kind)
          SRES_MISS, SRES_CLEAN: begin
            if (mdata_ev[i]) begin
              handover = 1'b1;
              ho_state = TS_READY;
            end else begin
              // the memory read runs under the watch, so the line goes to its waiters now
              handover = 1'b1;
              ho_state = TS_MEMWAIT;
              if (!mrd_out_ev[i]) begin
                mrd_out_ev[i] = 1'b1;
                // the direct slot goes to an issue report of the same cycle
                if (i_mrd_fast_ok && !i_snp_issued_valid) begin
                  o_mrd_fast     = 1'b1;
                  o_mrd_fast_idx = RI_W'(i);
                end else begin
                  need_mrd_ev[i] = 1'b1;
                end
              end
            end
          end
          SRES_MODIFIED: begin
            mod_ev[i]       = 1'b1;
            mdata_ev[i]     = 1'b0;
            resp_ev[i]      = RESP_OKAY;
            poisoned_ev[i]  = i_snp_poisoned;
            state           = TS_REFRESH;
            need_rrf_nxt[i] = 1'b1;
          end
          SRES_TIMEOUT: begin
            resp_ev[i]       = RESP_SLVERR;
            poisoned_ev[i]   = 1'b0;
            rrdy_pend_nxt[i] = 1'b1;
            state            = TS_QUAR;
          end
          SRES_LATE_MOD: begin
            rfr_ev[i]       = 1'b1;
            need_rrf_nxt[i] = 1'b1;
            qlate_nxt[i]    = 1'b0;
          end
          default: ;
        endcase
      end

      // refresh write ordered at the home node
      if (i_mwr_hs_valid && i_mwr_hs.kind == MWR_REFRESH && i_mwr_hs.trk == trk_idx_t'(i)) begin
        if (i_state[i] == TS_REFRESH) begin
          handover = 1'b1;
          ho_state = TS_READY;
        end else begin
          rfr_ev[i] = 1'b0;
        end
      end

      // quarantine ends; a failed read that has not been answered yet leaves the line and
      // waits for its pull
      if (state == TS_QUAR && qdone_ev[i] && !qlate_nxt[i] && !mrd_out_ev[i] && !rfr_ev[i] &&
          !handover) begin
        handover = 1'b1;
        ho_state = rrdy_pend_nxt[i] ? TS_READY : TS_DONE;
      end

      if (handover && ho_state == TS_READY) rrdy_pend_nxt[i] = 1'b1;

      // ready notification sent
      if (i_rrdy_sel[i]) begin
        rrdy_pend_nxt[i] = 1'b0;
        if (i_state[i] == TS_READY && i_rrdy_fail[i]) begin
          if (mrd_out_ev[i]) begin
            state               = TS_DRAIN;
            drain_rejoin_nxt[i] = 1'b0;
          end else begin
            state = TS_DONE;
          end
        end
        // answered in the cycle it becomes ready: from its arriving data, or at the end of
        // its quarantine
        if (handover && ho_state == TS_READY) ho_state = TS_DONE;
      end

      // pull, atomic with the invalidation watch
      if (i_pull_sel[i] && !stale_r[i]) begin
        if (early_r[i]) begin
          // fetched again ahead of its pull: the pull is answered refetch, and the pull that
          // follows takes the second fetch
          early_nxt[i]     = 1'b0;
          rrdy_pend_nxt[i] = 1'b1;
        end else if (mrd_out_ev[i]) begin
          state               = TS_DRAIN;
          drain_rejoin_nxt[i] = 1'b0;
        end else begin
          state = TS_DONE;
        end
      end

      // a stale read is fetched again at its pull, or as soon as its ordering point has passed.
      // reads held behind a stalled port then refetch side by side, where at their pulls they
      // would refetch one after another in the order of their IDs
      early_refetch = i_state[i] == TS_READY && state == TS_READY && stale_r[i] && i_passed[i] &&
                      rrdy_pend_r[i] && resp_r[i] == RESP_OKAY && !i_rrdy_sel[i] && !i_pull_sel[i];
      if ((i_pull_sel[i] && stale_r[i]) || early_refetch) begin
        watch_nxt[i] = 1'b0;
        stale_nxt[i] = 1'b0;
        if (mrd_out_ev[i]) begin
          state               = TS_DRAIN;
          drain_rejoin_nxt[i] = 1'b1;
        end else begin
          state              = TS_WAIT;
          rejoin_pend_nxt[i] = 1'b1;
        end
      end
      if (early_refetch) begin
        early_nxt[i]     = 1'b1;
        rrdy_pend_nxt[i] = 1'b0;
      end

      if (i_rj_sel[i]) rejoin_pend_nxt[i] = 1'b0;
      if (i_mrd_sel[i]) begin
        need_mrd_ev[i] = 1'b0;
        // a read without a snoop leaves its line once its memory read is issued
        if (i_state[i] == TS_MEMWAIT && i_tok[i] && !i_hov[i]) begin
          handover = 1'b1;
          ho_state = TS_MEMWAIT;
        end
      end
      if (i_rrf_sel[i]) need_rrf_nxt[i] = 1'b0;

      o_state[i]       = state;
      o_leave[i]       = handover;
      o_leave_state[i] = ho_state;
    end

    // a new read tracker, written after the loop like the rest of the allocation
    if (i_s0_new && !i_s0_new_wr) begin
      rd_idx_nxt[i_nf_rd] = i_alloc.rd_idx;
      spec_nxt[i_nf_rd]   = i_alloc.spec;
      pf_nxt[i_nf_rd]     = i_alloc.poison_fatal;
      stale_nxt[i_nf_rd]  = i_alloc.stale;
      early_nxt[i_nf_rd]  = 1'b0;
      watch_nxt[i_nf_rd]  = 1'b1;
    end
  end

  // a new fetch starts from empty results. kept apart from the results, which the table reads
  // before it decides the activation
  always_comb begin
    mdata_nxt    = mdata_ev & ~i_act;
    mod_nxt      = mod_ev & ~i_act;
    rfr_nxt      = rfr_ev & ~i_act;
    qdone_nxt    = qdone_ev & ~i_act;
    poisoned_nxt = poisoned_ev & ~i_act;
    need_mrd_nxt = need_mrd_ev | i_act_mem;
    mrd_out_nxt  = mrd_out_ev | i_act_mem;
    for (int i = 0; i < RD_TRK; i++) resp_nxt[i] = i_act[i] ? RESP_OKAY : resp_ev[i];
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r        <= '0;
      early_r        <= '0;
      mrd_out_r      <= '0;
      mdata_r        <= '0;
      mod_r          <= '0;
      rfr_r          <= '0;
      qdone_r        <= '0;
      qlate_r        <= '0;
      poisoned_r     <= '0;
      drain_rejoin_r <= '0;
      need_mrd_r     <= '0;
      need_rrf_r     <= '0;
      rrdy_pend_r    <= '0;
      rejoin_pend_r  <= '0;
    end else begin
      stale_r        <= stale_nxt;
      early_r        <= early_nxt;
      mrd_out_r      <= mrd_out_nxt;
      mdata_r        <= mdata_nxt;
      mod_r          <= mod_nxt;
      rfr_r          <= rfr_nxt;
      qdone_r        <= qdone_nxt;
      qlate_r        <= qlate_nxt;
      poisoned_r     <= poisoned_nxt;
      drain_rejoin_r <= drain_rejoin_nxt;
      need_mrd_r     <= need_mrd_nxt;
      need_rrf_r     <= need_rrf_nxt;
      rrdy_pend_r    <= rrdy_pend_nxt;
      rejoin_pend_r  <= rejoin_pend_nxt;
    end
  end

  // fields without reset
  always_ff @(posedge i_clk) begin
    spec_r   <= spec_nxt;
    pf_r     <= pf_nxt;
    watch_r  <= watch_nxt;
    rd_idx_r <= rd_idx_nxt;
    resp_r   <= resp_nxt;
  end

  // memory data that the own unit keeps for the read buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_keep_valid <= 1'b0;
    end else begin
      o_keep_valid <= i_mrd_rsp_valid && i_mrd_rsp.trk < trk_idx_t'(RD_TRK) &&
                      !mod_r[RI_W'(i_mrd_rsp.trk)] &&
                      !(i_snp_rsp_valid && i_snp_rsp.trk == i_mrd_rsp.trk &&
                        i_snp_rsp.kind == SRES_MODIFIED) &&
                      (i_state[RI_W'(i_mrd_rsp.trk)] == TS_SNOOP ||
                       i_state[RI_W'(i_mrd_rsp.trk)] == TS_MEMWAIT);
    end
  end

  always_ff @(posedge i_clk) begin
    o_keep_r <= RD_TRK_W'(i_mrd_rsp.trk);
  end

  always_comb begin
    for (int i = 0; i < RD_TRK; i++) begin
      o_resp[i]   = resp_r[i];
      o_rd_idx[i] = rd_idx_r[i];
    end
  end

  assign o_watch = watch_r;
  assign o_spec = spec_r;
  // a read fetched again ahead of its pull is still answered refetch at that pull
  assign o_stale = stale_r | early_r;
  assign o_poisoned = poisoned_r;
  assign o_poison_fatal = pf_r;
  assign o_need_mrd = need_mrd_r;
  assign o_need_rrf = need_rrf_r;
  assign o_rrdy_pend = rrdy_pend_r;
  assign o_rejoin_pend = rejoin_pend_r;

`ifndef SYNTHESIS
  a_qlate_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_act & qlate_r) == '0)
  else $error("read tracker activated while a late result of its quarantine is due");
`endif

endmodule
