module bhm_snp
  import bhm_pkg::*;
#(
    parameter int SLICE  = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // snoop requests from the tracker
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  snp_req_t i_req,

    // fabric
    output logic   o_osnp_valid,
    input  logic   i_osnp_ready,
    output osnp_t  o_osnp,
    output logic   o_osnp_spec,
    input  logic   i_spec_room,
    input  logic   i_cresp_valid,
    input  cresp_t i_cresp,
    input  logic   i_sdata_valid,
    input  sdata_t i_sdata,

    // decoded results
    output logic     o_rsp_valid,
    output snp_rsp_t o_rsp,
    output logic     o_issued_valid,
    output trk_idx_t o_issued_trk,

    // status
    output logic           o_err_valid,
    input  logic           i_err_ready,
    output err_evt_t       o_err,
    output logic     [2:0] o_perf_snoop,
    output logic     [2:0] o_perf_cresp,
    output logic           o_perf_timeout,
    output logic           o_idle
);

  // the tables hold the slice's own trackers, read trackers first
  localparam int NUM_TRK = RD_TRK + WR_TRK;
  localparam int IDX_W = $clog2(NUM_TRK);

  // timer scan of SCAN_W entries per cycle. a timeout is declared at most SCAN_GROUPS + 3 cycles
  // after it expires, plus one cycle for each other timer event or quarantine end served ahead
  // of it
  localparam int SCAN_W = 16;
  localparam int SCAN_GROUPS = (NUM_TRK + SCAN_W - 1) / SCAN_W;
  localparam int GROUP_W = $clog2(SCAN_GROUPS);
  localparam int LANE_W = $clog2(SCAN_W);
  // timeout and quarantine ends are kept as cycle counts. an end reads as passed for half the
  // count range after it, far beyond any timer lateness
  localparam int STAMP_W = 12;

  // a quarantine end is matched at the response bound and applied two cycles later, one cycle
  // after the decode of a response or data beat that arrived at the bound
  localparam int QUAR_END = RESP_BOUND;

  // result queue: room for the answer of every live snoop is reserved at issue
  localparam int RES_DEPTH = 2 ** $clog2(NUM_TRK + 64);
  localparam int RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int RES_PUSHES = 4;
  localparam int CREDIT_W = RES_CNT_W + 1;
  localparam int ISSUE_MARGIN = 8;
  localparam int TIMER_MARGIN = 5;

  localparam int ERR_DEPTH = 4;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int PEND_W = 16;

  localparam int DATA_RAM_W = STRB_W + DATA_W;

  typedef struct packed {
    logic busy;
    logic live;
    logic quar;
    logic rsp;
    logic modified;
    logic data;
    logic owed;
  } entry_t;

  typedef struct packed {
    trk_idx_t trk;
    snp_res_e kind;
    logic     err;
  } res_t;

  // table writes of one cycle, replayed onto the entries read in that cycle
  typedef struct packed {
    logic accept;
    logic issue;
    logic resp;
    logic data;
    logic timer;
    logic qend;
  } upd_t;

  // per-tracker state, packed so that synthesis keeps registers, not a memory port per entry
  entry_t     [   NUM_TRK-1:0]              entry_r;
  logic       [   NUM_TRK-1:0][  GEN_W-1:0] gen_r;
  snp_type_e  [   NUM_TRK-1:0]              kind_r;
  logic       [   NUM_TRK-1:0][STAMP_W-1:0] tmo_end_r;
  logic       [   NUM_TRK-1:0][STAMP_W-1:0] quar_end_r;
  logic       [   STAMP_W-1:0]              now_r;

  // issue
  logic                                     req_ready_r;
  logic                                     accept;
  snp_tag_t                                 new_tag;
  osnp_t                                    new_osnp;
  logic                                     out_valid_r;
  osnp_t                                    out_r;
  logic                                     skid_valid_r;
  osnp_t                                    skid_r;
  logic                                     out_valid_nxt;
  osnp_t                                    out_nxt;
  logic                                     skid_valid_nxt;
  osnp_t                                    skid_nxt;
  timeout_t                                 out_tmo_r;
  timeout_t                                 skid_tmo_r;
  timeout_t                                 out_tmo_nxt;
  timeout_t                                 skid_tmo_nxt;
  logic                                     out_spec_r;
  logic                                     skid_spec_r;
  logic                                     out_spec_nxt;
  logic                                     skid_spec_nxt;
  logic                                     handshake;
  trk_idx_t                                 hs_trk;
  logic       [   STAMP_W-1:0]              tmo_end;
  logic       [   STAMP_W-1:0]              quar_end;

  // credit
  logic       [  CREDIT_W-1:0]              resv_r;
  logic       [  CREDIT_W-1:0]              resv_nxt;
  logic       [           2:0]              release_cnt;
  logic       [           2:0]              release_r;
  logic       [  CREDIT_W-1:0]              credit_used;
  logic       [  CREDIT_W-1:0]              credit_r;
  logic                                     issue_room;
  logic                                     timer_room;

  // response inputs
  logic                                     cin_valid_r;
  cresp_t                                   cin_r;
  logic                                     din_valid_r;
  sdata_t                                   din_r;
  logic                                     c_range_r;
  logic                                     d_range_r;
  trk_idx_t                                 c_idx_nxt;
  trk_idx_t                                 d_idx_nxt;
  logic                                     cd_idx_eq_r;

  // table reads one cycle ahead of the decode
  upd_t                                     upd;
  upd_t                                     upd_r;
  entry_t                                   c_upd_r;
  entry_t                                   d_upd_r;
  entry_t                                   t_upd_r;
  logic       [     GEN_W-1:0]              acc_gen_r;
  snp_type_e                                acc_kind_r;
  trk_idx_t                                 c_in_idx;
  trk_idx_t                                 d_in_idx;
  trk_idx_t                                 t_in_idx;
  upd_t                                     c_hit_r;
  upd_t                                     d_hit_r;
  upd_t                                     t_hit_r;
  entry_t                                   c_rd_r;
  entry_t                                   d_rd_r;
  entry_t                                   t_rd_r;
  logic                                     c_gen_eq_r;
  logic                                     d_gen_eq_r;
  logic                                     t_gen_eq_r;
  snp_type_e                                c_kind_rd_r;
  entry_t                                   c_prev;
  entry_t                                   d_prev;
  entry_t                                   t_prev;
  logic                                     c_gen_ok;
  logic                                     d_gen_ok;
  logic                                     t_gen_ok;
  snp_type_e                                c_kind;

  // combined response decode
  trk_idx_t                                 c_idx;
  entry_t                                   c_base;
  entry_t                                   c_next;
  logic                                     c_match;
  logic                                     c_illegal;
  logic                                     c_take;
  logic                                     c_stray;
  logic                                     c_data_stray;
  logic                                     c_push;
  res_t                                     c_res;

  // data decode
  trk_idx_t                                 d_idx;
  entry_t                                   d_base;
  entry_t                                   d_next;
  logic                                     d_match;
  logic                                     d_take;
  logic                                     d_stray;
  logic                                     d_push;
  res_t                                     d_res;

  // timer
  logic       [   GROUP_W-1:0]              scan_group_r;
  logic       [    SCAN_W-1:0]              scan_timeout;
  logic       [    SCAN_W-1:0]              scan_quar;
  logic       [    SCAN_W-1:0]              scan_owed;
  logic       [    SCAN_W-1:0][  GEN_W-1:0] scan_gen;
  logic       [    SCAN_W-1:0]              pick_timeout_r;
  logic       [    SCAN_W-1:0]              pick_owed_r;
  logic       [    SCAN_W-1:0][  GEN_W-1:0] pick_gen_r;
  logic       [   GROUP_W-1:0]              pick_group_r;
  logic       [    SCAN_W-1:0]              pick_hit;
  logic       [    SCAN_W-1:0]              pick_sel;
  logic       [    SCAN_W-1:0]              pick_onehot;
  logic       [    LANE_W-1:0]              pick_lane;
  logic                                     pick_load;
  logic       [     GEN_W-1:0]              t2_gen_r;
  logic                                     t2_valid_r;
  trk_idx_t                                 t2_trk_r;
  logic                                     t2_owed_r;
  entry_t                                   t_base;
  logic                                     t_clash;
  logic                                     t_valid;
  entry_t                                   t_next;
  logic                                     t_late_done;
  logic                                     t_timeout;
  logic                                     t_declare;
  logic                                     t_owed_push;
  logic                                     t_late_push;
  logic                                     t_write;
  res_t                                     t_res;

  // quarantine ends
  logic       [   NUM_TRK-1:0]              end_due_r;
  logic       [   NUM_TRK-1:0]              end_cand;
  logic       [   NUM_TRK-1:0]              end_sel;
  logic       [SCAN_GROUPS-1:0]             cand_group;
  logic       [SCAN_GROUPS-1:0]             cand_group_first;
  logic       [SCAN_GROUPS-1:0][SCAN_W-1:0] cand_lane_first;
  trk_idx_t                                 cand_trk;
  logic                                     q_valid_r;
  trk_idx_t                                 q_trk_r;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                                   q_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     q_clash;
  logic                                     q_done;
  logic                                     q_retry;
  logic                                     q_late_done;
  logic                                     q_data_stray;
  logic       [   NUM_TRK-1:0]              pend_tmo_r;
  logic       [   NUM_TRK-1:0]              pend_late_r;
  logic                                     c_late;
  logic                                     d_late;
  logic                                     out_timeout;
  logic                                     out_late;
  logic                                     byp_valid_r;
  trk_idx_t                                 byp_trk_r;

  // result queue and output
  logic       [RES_PUSHES-1:0]              res_push;
  res_t       [RES_PUSHES-1:0]              res_in;
  logic       [RES_PUSHES-1:0]              res_push_r;
  res_t       [RES_PUSHES-1:0]              res_in_r;
  logic       [           2:0]              res_inflight;
  logic                                     res_pop;
  res_t                                     res_head;
  logic                                     res_empty;
  logic       [ RES_CNT_W-1:0]              res_count;
  logic                                     head_data;
  logic                                     head_fast;
  logic                                     p1_valid_r;
  logic                                     res_direct;
  res_t                                     p1_r;
  logic                                     p1_data_r;
  logic       [DATA_RAM_W-1:0]              data_q;
  line_addr_t                               addr_q;
  logic                                     rsp_valid_r;
  snp_rsp_t                                 rsp_r;
  logic                                     issued_valid_r;
  trk_idx_t                                 issued_trk_r;

  // error events
  logic                                     err_push;
  err_evt_t                                 err_in;
  logic                                     err_pop;
  logic                                     err_full;
  logic                                     err_empty;
  logic       [ ERR_CNT_W-1:0]              err_count;
  logic                                     err_room;
  logic       [    PEND_W-1:0]              stray_pend_r;
  logic       [    PEND_W-1:0]              illegal_pend_r;
  logic                                     drain_stray;
  logic                                     err_for_head;
  logic                                     drain_illegal;
  logic       [           1:0]              stray_new;
  logic       [           1:0]              stray_new_r;
  logic                                     illegal_new_r;

  // status
  logic       [           2:0]              perf_snoop_r;
  logic       [           2:0]              perf_cresp_r;
  logic                                     perf_timeout_r;
  logic                                     idle_r;
  logic                                     any_busy;

  function automatic logic [2:0] onehot3(logic [1:0] code);
    return 3'(1) << code;
  endfunction

  // an entry read last cycle, with the writes of that cycle applied in table order
  function automatic entry_t replay(entry_t read, upd_t hit, upd_t wr, entry_t c_val, entry_t d_val,
                                    entry_t t_val);
    entry_t value;
    value = read;
    if (wr.accept && hit.accept) value = '{busy: 1'b1, default: 1'b0};
    if (wr.issue && hit.issue) value.live = 1'b1;
    if (wr.resp && hit.resp) value = c_val;
    if (wr.data && hit.data) value = d_val;
    if (wr.timer && hit.timer) value = t_val;
    if (wr.qend && hit.qend) value = '0;
    return value;
  endfunction

  function automatic upd_t hits(trk_idx_t idx, trk_idx_t acc_idx, trk_idx_t hs_idx,
                                trk_idx_t resp_idx, trk_idx_t data_idx, trk_idx_t timer_idx,
                                trk_idx_t end_idx);
    return
    '{
        accept: idx == acc_idx,
        issue: idx == hs_idx,
        resp: idx == resp_idx,
        data: idx == data_idx,
        timer: idx == timer_idx,
        qend: idx == end_idx
    }
    ;
  endfunction

  // issue path

  assign o_req_ready = req_ready_r;
  assign accept      = i_req_valid && req_ready_r;
  assign new_tag     = '{gen: gen_r[IDX_W'(i_req.trk)] + 1'b1, trk: i_req.trk};
  assign new_osnp    = '{kind: i_req.kind, addr: i_req.addr, tag: new_tag};
  assign handshake   = out_valid_r && i_osnp_ready;
  assign hs_trk      = out_r.tag.trk;
  assign tmo_end     = now_r + STAMP_W'(out_tmo_r);
  assign quar_end    = now_r + STAMP_W'(QUAR_END);

  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_nxt        = out_r;
    out_tmo_nxt    = out_tmo_r;
    out_spec_nxt   = out_spec_r;
    skid_valid_nxt = skid_valid_r;
    skid_nxt       = skid_r;
    skid_tmo_nxt   = skid_tmo_r;
    skid_spec_nxt  = skid_spec_r;
    if (!out_valid_r || i_osnp_ready) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_nxt        = skid_r;
        out_tmo_nxt    = skid_tmo_r;
        out_spec_nxt   = skid_spec_r;
        skid_valid_nxt = accept;
        skid_nxt       = new_osnp;
        skid_tmo_nxt   = i_req.timeout;
        skid_spec_nxt  = i_req.spec;
      end else begin
        out_valid_nxt = accept;
        out_nxt       = new_osnp;
        out_tmo_nxt   = i_req.timeout;
        out_spec_nxt  = i_req.spec;
      end
    end else if (accept) begin
      skid_valid_nxt = 1'b1;
      skid_nxt       = new_osnp;
      skid_tmo_nxt   = i_req.timeout;
      skid_spec_nxt  = i_req.spec;
    end
  end

  // the answer of every live snoop has a reserved slot, timer results need free room
  // the room checks use last cycle's count, and the margins cover the two slots (one issue, one
  // timer result) it can grow by in a cycle
  assign credit_used = CREDIT_W'(res_count) + CREDIT_W'(res_inflight) + resv_r;
  assign issue_room  = credit_r + CREDIT_W'(ISSUE_MARGIN) <= CREDIT_W'(RES_DEPTH);
  assign timer_room  = credit_r + CREDIT_W'(TIMER_MARGIN) <= CREDIT_W'(RES_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ready_r  <= 1'b0;
      credit_r     <= '0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      req_ready_r  <= !skid_valid_nxt && issue_room && i_spec_room;
      credit_r     <= credit_used;
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r       <= out_nxt;
    out_tmo_r   <= out_tmo_nxt;
    out_spec_r  <= out_spec_nxt;
    skid_r      <= skid_nxt;
    skid_tmo_r  <= skid_tmo_nxt;
    skid_spec_r <= skid_spec_nxt;
  end

  // response inputs

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cin_valid_r <= 1'b0;
      din_valid_r <= 1'b0;
    end else begin
      cin_valid_r <= i_cresp_valid;
      din_valid_r <= i_sdata_valid;
    end
  end

  // the range checks and the index compare of the two decodes are registered with the inputs,
  // to keep them off the data ram write enable
  assign c_idx_nxt = i_cresp_valid ? c_in_idx : c_idx;
  assign d_idx_nxt = i_sdata_valid ? d_in_idx : d_idx;

  always_ff @(posedge i_clk) begin
    if (i_cresp_valid) begin
      cin_r     <= i_cresp;
      c_range_r <= 32'(i_cresp.tag.trk) < NUM_TRK;
    end
    if (i_sdata_valid) begin
      din_r     <= i_sdata;
      d_range_r <= 32'(i_sdata.tag.trk) < NUM_TRK;
    end
    cd_idx_eq_r <= c_idx_nxt == d_idx_nxt;
  end

  // table reads: the entries of arriving responses, data beats and timer picks are read in the
  // cycle before their decode, which sees them through the writes of the read cycle

  assign upd = '{
          accept: accept,
          issue: handshake,
          resp: c_take,
          data: d_take,
          timer: t_write,
          qend: q_done
      };
  assign c_in_idx = (32'(i_cresp.tag.trk) < NUM_TRK) ? i_cresp.tag.trk : '0;
  assign d_in_idx = (32'(i_sdata.tag.trk) < NUM_TRK) ? i_sdata.tag.trk : '0;
  assign t_in_idx = TRK_W'(int'(pick_group_r) * SCAN_W + int'(pick_lane));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r <= '0;
    end else begin
      upd_r <= upd;
    end
  end

  always_ff @(posedge i_clk) begin
    c_upd_r    <= c_next;
    d_upd_r    <= d_next;
    t_upd_r    <= t_next;
    acc_gen_r  <= new_osnp.tag.gen;
    acc_kind_r <= i_req.kind;
    if (i_cresp_valid) begin
      c_rd_r      <= entry_r[IDX_W'(c_in_idx)];
      c_gen_eq_r  <= gen_r[IDX_W'(c_in_idx)] == i_cresp.tag.gen;
      c_kind_rd_r <= kind_r[IDX_W'(c_in_idx)];
      c_hit_r     <= hits(c_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk_r, q_trk_r);
    end
    if (i_sdata_valid) begin
      d_rd_r     <= entry_r[IDX_W'(d_in_idx)];
      d_gen_eq_r <= gen_r[IDX_W'(d_in_idx)] == i_sdata.tag.gen;
      d_hit_r    <= hits(d_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk_r, q_trk_r);
    end
    t_rd_r     <= entry_r[IDX_W'(t_in_idx)];
    t_gen_eq_r <= gen_r[IDX_W'(t_in_idx)] == pick_gen_r[pick_lane];
    t_hit_r    <= hits(t_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk_r, q_trk_r);
  end

  // a generation changes only at issue, which leaves its entry not live
  always_comb begin
    c_prev   = replay(c_rd_r, c_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r);
    d_prev   = replay(d_rd_r, d_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r);
    t_prev   = replay(t_rd_r, t_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r);
    c_gen_ok = (upd_r.accept && c_hit_r.accept) ? (acc_gen_r == cin_r.tag.gen) : c_gen_eq_r;
    d_gen_ok = (upd_r.accept && d_hit_r.accept) ? (acc_gen_r == din_r.tag.gen) : d_gen_eq_r;
    t_gen_ok = (upd_r.accept && t_hit_r.accept) ? (acc_gen_r == t2_gen_r) : t_gen_eq_r;
    c_kind   = (upd_r.accept && c_hit_r.accept) ? acc_kind_r : c_kind_rd_r;
  end

  // combined response decode

  assign c_idx = (32'(cin_r.tag.trk) < NUM_TRK) ? cin_r.tag.trk : '0;
  assign c_base = c_prev;
  assign c_illegal = cin_valid_r && (cin_r.resp == cresp_e'(2'd3));
  assign c_match = cin_valid_r && !c_illegal && c_range_r && c_base.live && c_gen_ok;
  assign c_take = c_match && !c_base.rsp;
  assign c_stray = cin_valid_r && !c_illegal && !c_take;

  always_comb begin
    c_next       = c_base;
    c_push       = 1'b0;
    c_data_stray = 1'b0;
    c_res        = '{trk: c_idx, kind: SRES_MISS, err: 1'b0};
    if (c_take) begin
      c_next.rsp      = 1'b1;
      c_next.modified = (cin_r.resp == CRESP_MODIFIED);
      if (cin_r.resp != CRESP_MODIFIED) begin
        c_data_stray = c_base.data;
        if (!c_base.quar) begin
          c_push    = 1'b1;
          c_res.kind = (cin_r.resp == CRESP_CLEAN) ? SRES_CLEAN : SRES_MISS;
          c_res.err = (cin_r.resp == CRESP_CLEAN) && (c_kind != SNP_SR);
          c_next    = '0;
        end
      end else if (c_base.data) begin
        c_push = !c_base.owed;
        if (c_base.quar) begin
          c_res.kind = SRES_LATE_MOD;
        end else begin
          c_res.kind = SRES_MODIFIED;
          c_next     = '0;
        end
      end
    end
  end

  // data decode, after the response of the same cycle

  assign d_idx   = (32'(din_r.tag.trk) < NUM_TRK) ? din_r.tag.trk : '0;
  assign d_base  = (c_take && cd_idx_eq_r) ? c_next : d_prev;
  assign d_match = din_valid_r && d_range_r && d_base.live && d_gen_ok;
  assign d_take  = d_match && !d_base.data && !(d_base.rsp && !d_base.modified);
  assign d_stray = din_valid_r && !d_take;

  always_comb begin
    d_next = d_base;
    d_push = 1'b0;
    d_res  = '{trk: d_idx, kind: SRES_MODIFIED, err: 1'b0};
    if (d_take) begin
      d_next.data = 1'b1;
      if (d_base.rsp) begin
        d_push = !d_base.owed;
        if (d_base.quar) begin
          d_res.kind = SRES_LATE_MOD;
        end else begin
          d_next = '0;
        end
      end
    end
  end

  // timer scan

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
      if (idx < NUM_TRK) begin
        past_tmo = now_r - tmo_end_r[idx];
        past_quar = now_r - quar_end_r[idx];
        scan_timeout[lane] = entry_r[idx].live && !entry_r[idx].quar && !past_tmo[STAMP_W-1];
        scan_quar[lane] = entry_r[idx].quar && !past_quar[STAMP_W-1];
        scan_owed[lane] = entry_r[idx].owed && timer_room;
        scan_gen[lane] = gen_r[idx];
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

  // quarantine ends. every end falls due at its own count, because a slice makes at most one
  // snoop handshake a cycle, and the scan marks any end it finds passed as a fallback. a due end
  // waits while its tracker owes its timeout result or has a TIMEOUT or LATE_MOD result on its way
  // to the output, so it never overtakes one, and is then picked lowest tracker first. the end
  // is applied to the table outside the timer decode, so it never waits for timer events
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      end_cand[i] = end_due_r[i] && entry_r[i].quar && !entry_r[i].owed && !pend_tmo_r[i] &&
                    !pend_late_r[i];
    end
  end

  always_comb begin
    logic [SCAN_W-1:0] lanes;
    cand_trk = '0;
    end_sel  = '0;
    for (int g = 0; g < SCAN_GROUPS; g++) begin
      lanes = '0;
      for (int lane = 0; lane < SCAN_W; lane++) begin
        if (g * SCAN_W + lane < NUM_TRK) lanes[lane] = end_cand[g*SCAN_W+lane];
      end
      cand_group[g]      = (lanes != '0);
      cand_lane_first[g] = lanes & ~(lanes - 1'b1);
    end
    cand_group_first = cand_group & ~(cand_group - 1'b1);
    for (int g = 0; g < SCAN_GROUPS; g++) begin
      for (int lane = 0; lane < SCAN_W; lane++) begin
        if (g * SCAN_W + lane < NUM_TRK && cand_group_first[g] && cand_lane_first[g][lane]) begin
          end_sel[g*SCAN_W+lane] = 1'b1;
          cand_trk |= TRK_W'(g * SCAN_W + lane);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_due_r <= '0;
      q_valid_r <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        end_due_r[i] <= entry_r[i].quar && ((end_due_r[i] && !end_sel[i]) ||
                        (quar_end_r[i] == now_r) ||
                        (scan_quar[i%SCAN_W] && (i / SCAN_W == int'(scan_group_r))) ||
                        (q_retry && (32'(q_trk_r) == i)));
      end
      q_valid_r <= (cand_group != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    q_trk_r <= cand_trk;
  end

  // the picked end is applied from the registered entry. a response or data beat of its tracker
  // in decode in this cycle, or a result pushed since the pick, sends it back to wait. the raw
  // tags are compared, because a tag out of range never names a picked tracker
  assign q_entry      = entry_r[IDX_W'(q_trk_r)];
  assign q_clash      = (cin_valid_r && cin_r.tag.trk == q_trk_r) ||
                        (din_valid_r && din_r.tag.trk == q_trk_r);
  assign q_done       = q_valid_r && q_entry.quar && !q_entry.owed && !q_clash &&
                        !pend_tmo_r[IDX_W'(q_trk_r)] && !pend_late_r[IDX_W'(q_trk_r)];
  assign q_retry      = q_valid_r && q_entry.quar && !q_done;
  assign q_late_done  = q_entry.rsp && q_entry.modified && q_entry.data;
  assign q_data_stray = q_done && q_entry.data && !q_entry.rsp;

  // timer events. a picked entry may have been answered, or freed and issued again, since its
  // group was scanned, so its generation and state are checked again here. a timer event that meets
  // a response or data beat of its tracker is dropped and found again by the next scan, so a
  // complete answer in that cycle beats the timeout.
  // a timeout is declared whether or not the result queue has room. without room its result
  // is owed and queued by a later scan, together with a late MODIFIED that completed meanwhile,
  // so a stalled error channel never delays the declaration
  assign t_base = t_prev;
  assign t_clash = (c_take && (c_idx == t2_trk_r)) || (d_take && (d_idx == t2_trk_r));

  assign t_late_done = t_base.rsp && t_base.modified && t_base.data;
  assign t_valid = t2_valid_r && !t_clash && t_gen_ok;
  assign t_declare = t_valid && !t2_owed_r && t_base.live && !t_base.quar;
  assign t_owed_push = t_valid && t2_owed_r && t_base.owed && timer_room;
  assign t_timeout = (t_declare && timer_room) || t_owed_push;
  assign t_late_push = t_owed_push && t_late_done;
  assign t_write = t_declare || t_owed_push;

  always_comb begin
    t_next = t_base;
    t_res  = '{trk: t2_trk_r, kind: SRES_TIMEOUT, err: 1'b1};
    if (t_declare) begin
      t_next.quar = 1'b1;
      t_next.owed = !timer_room;
    end else if (t_owed_push) begin
      t_next.owed = 1'b0;
    end
  end

  // per-tracker state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_TRK; i++) begin
        entry_r[i] <= '0;
        gen_r[i]   <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (accept && (32'(i_req.trk) == i)) begin
          entry_r[i] <= '{busy: 1'b1, default: 1'b0};
          gen_r[i]   <= new_osnp.tag.gen;
        end
        if (handshake && (32'(hs_trk) == i)) entry_r[i].live <= 1'b1;
        if (q_done && (32'(q_trk_r) == i)) entry_r[i] <= '0;
        if (c_take && (32'(c_idx) == i)) entry_r[i] <= c_next;
        if (d_take && (32'(d_idx) == i)) entry_r[i] <= d_next;
        if (t_write && (32'(t2_trk_r) == i)) entry_r[i] <= t_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (accept && (32'(i_req.trk) == i)) kind_r[i] <= i_req.kind;
      if (handshake && (32'(hs_trk) == i)) begin
        tmo_end_r[i]  <= tmo_end;
        quar_end_r[i] <= quar_end;
      end
    end
  end

  // snoop line of each tracker, read for error records. the table enables are gated by reset
  // because their registers are undefined until the first reset edge
  bhm_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(LINE_ADDR_W)
  ) u_addr_ram (
      .i_clk    (i_clk),
      .i_wr_en  (accept && i_rst_n),
      .i_wr_addr(IDX_W'(i_req.trk)),
      .i_wr_data(i_req.addr),
      .i_rd_en  (res_pop && res_head.err && i_rst_n),
      .i_rd_addr(IDX_W'(res_head.trk)),
      .o_rd_data(addr_q)
  );

  // snoop data by tracker, written when a beat is taken and read when its result leaves
  bhm_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(DATA_RAM_W)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (d_take && i_rst_n),
      .i_wr_addr(IDX_W'(d_idx)),
      .i_wr_data({din_r.poison, din_r.data}),
      .i_rd_en  (res_pop && head_data && i_rst_n),
      .i_rd_addr(IDX_W'(res_head.trk)),
      .o_rd_data(data_q)
  );

  // result queue, lanes in the order results must reach the tracker

  assign res_push[0] = c_push;
  assign res_in[0] = c_res;
  assign res_push[1] = d_push;
  assign res_in[1] = d_res;
  assign res_push[2] = t_timeout;
  assign res_in[2] = t_res;
  assign res_push[3] = t_late_push;
  assign res_in[3] = '{trk: t2_trk_r, kind: SRES_LATE_MOD, err: 1'b0};
  assign res_inflight = 3'(res_push_r[0]) + 3'(res_push_r[1]) + 3'(res_push_r[2])
                        + 3'(res_push_r[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_push_r <= '0;
    else res_push_r <= res_push;
  end

  always_ff @(posedge i_clk) begin
    res_in_r <= res_in;
  end

  bhm_snp_resq #(
      .WIDTH ($bits(res_t)),
      .DEPTH (RES_DEPTH),
      .PUSHES(RES_PUSHES)
  ) u_resq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (res_push_r),
      .i_data (res_in_r),
      .i_pop  (res_pop),
      .o_data (res_head),
      .o_empty(res_empty),
      .o_count(res_count)
  );

  always_comb begin
    resv_nxt = resv_r + CREDIT_W'(accept) - CREDIT_W'(release_r);
  end

  // released reservations are registered with the pushes, so for one cycle a result is counted
  // both as reserved and as queued, which only errs toward less room
  assign release_cnt = 3'(c_push) + 3'(d_push) + 3'(t_late_push) + 3'(q_done && !q_late_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r    <= '0;
      release_r <= '0;
    end else begin
      resv_r    <= resv_nxt;
      release_r <= release_cnt;
    end
  end

  // the issue report has its own channel and goes out in the cycle after the handshake.
  // a result with an error record leaves the queue only when the event fifo has room for it
  assign err_room  = (err_count <= ERR_CNT_W'(ERR_DEPTH - 2));
  assign head_data = (res_head.kind == SRES_MODIFIED) || (res_head.kind == SRES_LATE_MOD);
  // a quarantine end applied in this cycle takes the output register in the next one, so no
  // result enters the ram read stage while an end is picked and none goes straight out in the
  // cycle after
  assign head_fast = !head_data && !res_head.err && !p1_valid_r;
  assign res_pop   = !res_empty && (!res_head.err || err_room) && !(q_valid_r && !head_fast) &&
                     !(byp_valid_r && head_fast);

  // a result without data or error record skips the ram read stage when that stage is empty,
  // so results still leave in queue order
  assign res_direct = res_pop && head_fast;

  // quarantine ends never enter the queue. TIMEOUT and LATE_MOD results are marked per tracker
  // from their push until they leave the ram read stage, and an end waits for them
  assign c_late      = c_push && (c_res.kind == SRES_LATE_MOD);
  assign d_late      = d_push && (d_res.kind == SRES_LATE_MOD);
  assign out_timeout = p1_valid_r && (p1_r.kind == SRES_TIMEOUT);
  assign out_late    = p1_valid_r && (p1_r.kind == SRES_LATE_MOD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_tmo_r  <= '0;
      pend_late_r <= '0;
      byp_valid_r <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (t_timeout && (32'(t2_trk_r) == i)) pend_tmo_r[i] <= 1'b1;
        else if (out_timeout && (32'(p1_r.trk) == i)) pend_tmo_r[i] <= 1'b0;
        if ((c_late && (32'(c_idx) == i)) || (d_late && (32'(d_idx) == i)) ||
            (t_late_push && (32'(t2_trk_r) == i)))
          pend_late_r[i] <= 1'b1;
        else if (out_late && (32'(p1_r.trk) == i)) pend_late_r[i] <= 1'b0;
      end
      byp_valid_r <= q_done;
    end
  end

  always_ff @(posedge i_clk) begin
    byp_trk_r <= q_trk_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      rsp_valid_r <= 1'b0;
      issued_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= res_pop && !res_direct;
      rsp_valid_r <= p1_valid_r || res_direct || byp_valid_r;
      issued_valid_r <= handshake;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_pop) begin
      p1_r      <= res_head;
      p1_data_r <= head_data;
    end
    if (handshake) begin
      issued_trk_r <= hs_trk;
    end
  end

  // the output register is loaded every cycle under registered selects, so the queue head
  // reaches it through no pop decision. it is read only while its valid is set
  always_ff @(posedge i_clk) begin
    if (byp_valid_r) begin
      rsp_r.trk  <= byp_trk_r;
      rsp_r.kind <= SRES_QUAR_DONE;
    end else if (p1_valid_r) begin
      rsp_r.trk  <= p1_r.trk;
      rsp_r.kind <= p1_r.kind;
    end else begin
      rsp_r.trk  <= res_head.trk;
      rsp_r.kind <= res_head.kind;
    end
    rsp_r.poison <= (p1_valid_r && p1_data_r) ? data_q[DATA_RAM_W-1-:STRB_W] : '0;
    rsp_r.data   <= (p1_valid_r && p1_data_r) ? data_q[DATA_W-1:0] : '0;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_issued_valid = issued_valid_r;
  assign o_issued_trk = issued_trk_r;

  // error events

  // records of the result queue go first, so strays drain only while its head has none
  assign err_for_head = !res_empty && res_head.err;
  assign drain_illegal = !(p1_valid_r && p1_r.err) && !err_for_head && !err_full
                         && (illegal_pend_r != '0);
  assign drain_stray   = !(p1_valid_r && p1_r.err) && !err_for_head && !err_full
                         && (illegal_pend_r == '0) && (stray_pend_r != '0);
  assign err_push = (p1_valid_r && p1_r.err) || drain_illegal || drain_stray;
  assign stray_new = 2'(c_stray) + 2'(c_data_stray) + 2'(d_stray) + 2'(q_data_stray);

  always_comb begin
    err_in = '{
        code: ERR_STRAY,
        fatal: 1'b0,
        src: ESRC_SLICE,
        unit: 2'(SLICE),
        id: '0,
        addr: '0
    };
    if (p1_valid_r && p1_r.err) begin
      err_in.code = (p1_r.kind == SRES_TIMEOUT) ? ERR_TIMEOUT : ERR_CLEAN_INV;
      err_in.addr = {addr_q, LINE_OFFSET_W'(0)};
    end else if (drain_illegal) begin
      err_in.code = ERR_ILLEGAL;
    end
  end

  // new stray counts are registered ahead of the running sums, to keep the adders out of the
  // decode stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_new_r    <= '0;
      illegal_new_r  <= 1'b0;
      stray_pend_r   <= '0;
      illegal_pend_r <= '0;
    end else begin
      stray_new_r    <= stray_new;
      illegal_new_r  <= c_illegal;
      stray_pend_r   <= stray_pend_r + PEND_W'(stray_new_r) - PEND_W'(drain_stray);
      illegal_pend_r <= illegal_pend_r + PEND_W'(illegal_new_r) - PEND_W'(drain_illegal);
    end
  end

  assign err_pop = !err_empty && i_err_ready;

  bhm_fifo #(
      .WIDTH($bits(err_evt_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (err_push),
      .i_data (err_in),
      .o_full (err_full),
      .i_pop  (err_pop),
      .o_data (o_err),
      .o_empty(err_empty),
      .o_count(err_count)
  );

  assign o_err_valid = !err_empty;

  // status

  always_comb begin
    any_busy = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) any_busy |= entry_r[i].busy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_snoop_r   <= '0;
      perf_cresp_r   <= '0;
      perf_timeout_r <= 1'b0;
      idle_r         <= 1'b0;
    end else begin
      perf_snoop_r <= handshake ? onehot3(out_r.kind) : '0;
      perf_cresp_r <= c_take ? onehot3(cin_r.resp) : '0;
      perf_timeout_r <= t_declare;
      idle_r <= !any_busy && !out_valid_r && !skid_valid_r && res_empty && (res_push_r == '0)
                && !p1_valid_r && !q_valid_r && !byp_valid_r
                && !rsp_valid_r && !issued_valid_r && err_empty && (stray_pend_r == '0) && (illegal_pend_r == '0)
                && (stray_new_r == '0) && !illegal_new_r
                && !cin_valid_r && !din_valid_r;
    end
  end

  assign o_osnp_valid   = out_valid_r;
  assign o_osnp         = out_r;
  assign o_osnp_spec    = out_spec_r;
  assign o_perf_snoop   = perf_snoop_r;
  assign o_perf_cresp   = perf_cresp_r;
  assign o_perf_timeout = perf_timeout_r;
  assign o_idle         = idle_r;

`ifndef SYNTHESIS
  logic [STAMP_W-1:0] stamp_r[NUM_TRK];

  always_ff @(posedge i_clk) begin
    if (handshake) stamp_r[IDX_W'(hs_trk)] <= now_r;
  end

  a_req_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> 32'(i_req.trk) < NUM_TRK)
  else $error("snoop request for a tracker out of range");
  a_req_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !entry_r[IDX_W'(i_req.trk)].busy)
  else $error("second snoop for a tracker with one outstanding");
  a_osnp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_osnp_valid && !i_osnp_ready |=> o_osnp_valid && $stable(
      o_osnp
  ))
  else $error("osnp dropped or changed before its handshake");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("error event dropped or changed before its handshake");
  a_hs_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake |-> entry_r[IDX_W'(hs_trk)].busy && !entry_r[IDX_W'(hs_trk)].live)
  else $error("osnp handshake for a tracker not waiting to issue");
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_used <= CREDIT_W'(RES_DEPTH))
  else $error("result queue credit exceeded");
  a_err_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full)
  else $error("error event pushed into a full fifo");
  a_pend_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stray_pend_r != '1) && (illegal_pend_r != '1))
  else $error("pending stray count saturated");
  a_bypass_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) byp_valid_r |-> !p1_valid_r && !res_direct)
  else $error("quarantine end met a queued result at the output register");
  a_bypass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_done |-> !(res_push_r[0] && res_in_r[0].trk == q_trk_r)
            && !(res_push_r[1] && res_in_r[1].trk == q_trk_r)
            && !(res_push_r[2] && res_in_r[2].trk == q_trk_r)
            && !(res_push_r[3] && res_in_r[3].trk == q_trk_r))
  else $error("quarantine end overtakes a result of its tracker");
  a_quar_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_done |-> (now_r - stamp_r[IDX_W'(q_trk_r)]) > STAMP_W'(RESP_BOUND))
  else $error("quarantine ended before the response bound");
  a_cin_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cin_valid_r |-> c_range_r == (32'(cin_r.tag.trk) < NUM_TRK))
  else $error("registered response range check differs from its tag");
  a_din_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    din_valid_r |-> d_range_r == (32'(din_r.tag.trk) < NUM_TRK))
  else $error("registered data range check differs from its tag");
  a_cd_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cin_valid_r && din_valid_r |-> cd_idx_eq_r == (c_idx == d_idx))
  else $error("registered index compare differs from the decode indices");
`endif

endmodule
