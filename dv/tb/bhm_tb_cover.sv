module bhm_tb_cover
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
  parameter int RD_TRK = NUM_RD_TRK
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic [NUM_SLICES-1:0]                 i_osnp_valid,
  input logic [NUM_SLICES-1:0]                 i_osnp_ready,
  input logic [NUM_SLICES-1:0][1:0]            i_osnp_type,
  input logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]  i_osnp_tag,
  input logic [NUM_SLICES-1:0]                 i_cresp_valid,
  input logic [NUM_SLICES-1:0][1:0]            i_cresp_resp,
  input logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]  i_cresp_tag,
  input logic [NUM_SLICES-1:0]                 i_isnp_valid,
  input logic [NUM_SLICES-1:0]                 i_isnp_ready,
  input logic [NUM_SLICES-1:0]                 i_isnp_type,
  input logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]  i_isnp_tag,
  input logic [NUM_SLICES-1:0]                 i_iresp_valid,
  input logic [NUM_SLICES-1:0]                 i_iresp_resp,
  input logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]  i_iresp_tag,
  input logic                                  i_irq_nonfatal,
  input logic                                  i_irq_fatal
);

  localparam int NUM_TRK = 1 << TRK_W;
  localparam int NUM_CNT = 41;

  // holder of a line at an inbound snoop lookup, by its tracker state
  typedef enum int {
    H_NONE,
    H_UNISSUED,
    H_SNOOP,
    H_READ_DONE,
    H_READ_REFRESH,
    H_WRITE_NOSNOOP,
    H_WRITE_OWNED,
    H_WRITE_FAILED,
    H_QUARANTINE,
    H_OTHER
  } holder_e;

  // request kind by snoop answer and port mode
  covergroup cg_request with function sample(int kind, int answer, int mode);
    cp_kind: coverpoint kind {
      bins read = {SNP_SR};
      bins partial_write = {SNP_SRI};
      bins full_write = {SNP_SI};
    }
    cp_answer: coverpoint answer {
      bins miss = {CRESP_MISS};
      bins clean = {CRESP_CLEAN};
      bins modified = {CRESP_MODIFIED};
    }
    cp_mode: coverpoint mode {
      bins strict = {ORD_STRICT};
      bins ro = {ORD_RO};
      bins ro_ido = {ORD_RO_IDO};
    }
    x_kind_answer_mode: cross cp_kind, cp_answer, cp_mode;
  endgroup

  covergroup cg_nonsnooped with function sample(bit write, int mode);
    cp_write: coverpoint write {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    cp_mode: coverpoint mode {
      bins strict = {ORD_STRICT};
      bins ro = {ORD_RO};
      bins ro_ido = {ORD_RO_IDO};
    }
    x_write_mode: cross cp_write, cp_mode;
  endgroup

  covergroup cg_error with function sample(int code);
    cp_code: coverpoint code {
      bins cross_4k = {ERR_CROSS_4K};
      bins fixed_excl = {ERR_FIXED_EXCL};
      bins wlast = {ERR_WLAST};
      bins decode = {ERR_DECODE};
      bins wpoison = {ERR_WPOISON};
      bins clean_inv = {ERR_CLEAN_INV};
      bins timeout = {ERR_TIMEOUT};
      bins stray = {ERR_STRAY};
      bins mem_slverr = {ERR_MEM_SLVERR};
      bins mem_decerr = {ERR_MEM_DECERR};
      bins rpoison = {ERR_RPOISON};
      bins refresh = {ERR_REFRESH};
      bins illegal = {ERR_ILLEGAL};
    }
  endgroup

  covergroup cg_inbound with function sample(int holder, bit invalidate);
    cp_holder: coverpoint holder {
      bins none = {H_NONE};
      bins unissued = {H_UNISSUED};
      bins snoop = {H_SNOOP};
      bins read_done = {H_READ_DONE};
      bins read_refresh = {H_READ_REFRESH};
      bins write_nosnoop = {H_WRITE_NOSNOOP};
      bins write_owned = {H_WRITE_OWNED};
      bins write_failed = {H_WRITE_FAILED};
      bins quarantine = {H_QUARANTINE};
      bins other = {H_OTHER};
    }
    cp_kind: coverpoint invalidate {
      bins read = {1'b0};
      bins invalidate = {1'b1};
    }
    x_holder_kind: cross cp_holder, cp_kind;
  endgroup

  covergroup cg_answer with function sample(bit released, bit invalidate);
    cp_answer: coverpoint released {
      bins miss = {1'b0};
      bins released = {1'b1};
    }
    cp_kind: coverpoint invalidate {
      bins read = {1'b0};
      bins invalidate = {1'b1};
    }
    x_answer_kind: cross cp_answer, cp_kind;
  endgroup

  covergroup cg_event with function sample(int unsigned events);
    cp_release: coverpoint events[0] { bins hit = {1'b1}; }
    cp_yield: coverpoint events[1] { bins hit = {1'b1}; }
    cp_handover: coverpoint events[2] { bins hit = {1'b1}; }
    cp_refetch: coverpoint events[3] { bins hit = {1'b1}; }
    cp_replay: coverpoint events[4] { bins hit = {1'b1}; }
    cp_quarantine: coverpoint events[5] { bins hit = {1'b1}; }
    cp_stall: coverpoint events[6] { bins hit = {1'b1}; }
    cp_irq_nonfatal: coverpoint events[7] { bins hit = {1'b1}; }
    cp_irq_fatal: coverpoint events[8] { bins hit = {1'b1}; }
  endgroup

  covergroup cg_counter with function sample(int index);
    cp_index: coverpoint index { bins counter[] = {[0:NUM_CNT-1]}; }
  endgroup

  cg_request    request_cg = new;
  cg_nonsnooped nonsnooped_cg = new;
  cg_error      error_cg = new;
  cg_inbound    inbound_cg = new;
  cg_answer     answer_cg = new;
  cg_event      event_cg = new;
  cg_counter    counter_cg = new;

  logic [NUM_SLICES-1:0][8:0] slice_events;
  logic irq_nonfatal_r, irq_fatal_r;

  // outbound snoops, answers and inbound lookups of each slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [1:0]       kind_r [NUM_TRK];
    logic [GEN_W-1:0] gen_r  [NUM_TRK];
    logic [NUM_TRK-1:0] live_r;
    logic             isnp_kind_r [1 << FAB_TAG_W];

    always @(posedge i_clk) begin
      int trk;
      int holder;
      int idx;
      trk_state_e state;
      if (!i_rst_n) begin
        live_r <= '0;
      end else begin
        if (i_osnp_valid[s] && i_osnp_ready[s]) begin
          trk = int'(i_osnp_tag[s][TRK_W-1:0]);
          kind_r[trk] <= i_osnp_type[s];
          gen_r[trk] <= i_osnp_tag[s][SNP_TAG_W-1:TRK_W];
          live_r[trk] <= 1'b1;
        end

        // the first answer to a live snoop; strays and duplicates are left out
        if (i_cresp_valid[s]) begin
          trk = int'(i_cresp_tag[s][TRK_W-1:0]);
          if (live_r[trk] && gen_r[trk] == i_cresp_tag[s][SNP_TAG_W-1:TRK_W]) begin
            live_r[trk] <= 1'b0;
            request_cg.sample(int'(kind_r[trk]), int'(i_cresp_resp[s]),
                int'(bhm_tb.u_dut.u_csr.ord_mode_r[bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.port_r[trk]]));
          end
        end

        if (bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.i_s0_new &&
            !bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.i_alloc.snoop)
          nonsnooped_cg.sample(bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.i_s0_new_wr,
              int'(bhm_tb.u_dut.u_csr.ord_mode_r[bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.i_s0_port]));

        // the holder's state at the second stage of the inbound lookup
        if (bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_srch.p2_v_r &&
            bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_srch.p2_op_r == 2'd3) begin
          idx = int'(bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_srch.p2_hold_idx);
          state = bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.state_r[idx];
          if (bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_srch.p2_hold == '0) holder = H_NONE;
          else if (state inside {TS_ALLOC, TS_WAIT, TS_ISSUE}) holder = H_UNISSUED;
          else if (state == TS_SNOOP) holder = H_SNOOP;
          else if (state == TS_QUAR) holder = H_QUARANTINE;
          else if (idx < RD_TRK && state == TS_REFRESH) holder = H_READ_REFRESH;
          else if (idx < RD_TRK && state inside {TS_MEMWAIT, TS_READY, TS_DRAIN, TS_DONE})
            holder = H_READ_DONE;
          else if (idx >= RD_TRK && state == TS_OWN &&
                   !bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.snoop_r[idx])
            holder = H_WRITE_NOSNOOP;
          else if (idx >= RD_TRK && state inside {TS_OWN, TS_OWNING}) holder = H_WRITE_OWNED;
          else if (idx >= RD_TRK && state == TS_FAILW) holder = H_WRITE_FAILED;
          else holder = H_OTHER;
          inbound_cg.sample(holder, bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_srch.p2_kind_r);
        end

        // inbound answers at the fabric port, by the kind of the snoop they answer
        if (i_isnp_valid[s] && i_isnp_ready[s]) isnp_kind_r[i_isnp_tag[s]] <= i_isnp_type[s];
        if (i_iresp_valid[s]) answer_cg.sample(i_iresp_resp[s], isnp_kind_r[i_iresp_tag[s]]);
      end
    end

    // release, yield, hand-over to a waiter, refetch, replay, quarantine and inbound stall
    assign slice_events[s][0] = bhm_tb.u_dut.slice_perf[s].release_done;
    assign slice_events[s][1] = |bhm_tb.u_dut.g_slice[s].u_slice.u_trk.o_yield;
    assign slice_events[s][2] = |(bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.hov_nxt &
                                  ~bhm_tb.u_dut.g_slice[s].u_slice.u_trk.u_tbl.hov_r);
    assign slice_events[s][3] = bhm_tb.u_dut.slice_perf[s].refetch;
    assign slice_events[s][4] = bhm_tb.u_dut.slice_perf[s].replay;
    assign slice_events[s][5] = bhm_tb.u_dut.slice_perf[s].timeout;
    assign slice_events[s][6] = bhm_tb.u_dut.slice_perf[s].stall;
    assign slice_events[s][8:7] = '0;
  end

  // errors, counters and interrupts
  always @(posedge i_clk) begin
    int unsigned events;
    if (i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++)
        if (bhm_tb.u_dut.port_err_valid[p] && bhm_tb.u_dut.port_err_ready[p])
          error_cg.sample(int'(bhm_tb.u_dut.port_err[p].code));
      for (int s = 0; s < NUM_SLICES; s++)
        if (bhm_tb.u_dut.slice_err_valid[s] && bhm_tb.u_dut.slice_err_ready[s])
          error_cg.sample(int'(bhm_tb.u_dut.slice_err[s].code));
      for (int k = 0; k < NUM_CNT; k++)
        if (bhm_tb.u_dut.u_csr.u_cnt.inc_nxt[k] != '0) counter_cg.sample(k);
      events = '0;
      for (int s = 0; s < NUM_SLICES; s++) events |= 32'(slice_events[s]);
      events[7] = i_irq_nonfatal && !irq_nonfatal_r;
      events[8] = i_irq_fatal && !irq_fatal_r;
      if (events != 0) event_cg.sample(events);
    end
    irq_nonfatal_r <= i_rst_n && i_irq_nonfatal;
    irq_fatal_r <= i_rst_n && i_irq_fatal;
  end

endmodule

bind bhm_tb bhm_tb_cover #(
  .RD_TRK(RD_TRK)
) u_cover (
  .i_clk          (clk),
  .i_rst_n        (rst_n),
  .i_osnp_valid   (osnp_valid),
  .i_osnp_ready   (osnp_ready),
  .i_osnp_type    (osnp_type),
  .i_osnp_tag     (osnp_tag),
  .i_cresp_valid  (cresp_valid),
  .i_cresp_resp   (cresp_resp),
  .i_cresp_tag    (cresp_tag),
  .i_isnp_valid   (isnp_valid),
  .i_isnp_ready   (isnp_ready),
  .i_isnp_type    (isnp_type),
  .i_isnp_tag     (isnp_tag),
  .i_iresp_valid  (iresp_valid),
  .i_iresp_resp   (iresp_resp),
  .i_iresp_tag    (iresp_tag),
  .i_irq_nonfatal (irq_nonfatal),
  .i_irq_fatal    (irq_fatal)
);
