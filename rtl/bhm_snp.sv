module bhm_snp
  import bhm_pkg::*;
  import bhm_snp_pkg::*;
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
    output logic     o_qend_valid,
    output trk_idx_t o_qend_trk,
    output logic     o_qend_late,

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

  // timer scan of SCAN_W entries per cycle. a timeout is declared at most
  // NUM_TRK / SCAN_W + 3 cycles after it expires, plus one cycle for each other timer event or
  // quarantine end served ahead of it
  localparam int SCAN_W = 16;
  // timeout and quarantine ends are kept as cycle counts. an end reads as passed for half the
  // count range after it, far beyond any timer lateness
  localparam int STAMP_W = 12;

  // result queue: room for the answer of every live snoop is reserved at issue
  localparam int RES_DEPTH = 2 ** $clog2(NUM_TRK + 64);
  localparam int RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int RES_PUSHES = 4;
  localparam int CREDIT_W = RES_CNT_W + 1;
  localparam int ISSUE_MARGIN = 8;
  localparam int TIMER_MARGIN = 5;

  typedef struct packed {
    logic busy;
    logic live;
    logic quar;
    logic rsp;
    logic modified;
    logic data;
    logic owed;
  } entry_t;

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
  logic       [   NUM_TRK-1:0]              live_vec;
  logic       [   NUM_TRK-1:0]              quar_vec;
  logic       [   NUM_TRK-1:0]              owed_vec;
  logic       [   STAMP_W-1:0]              now;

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
  trk_idx_t                                 t_in_idx;
  logic       [     GEN_W-1:0]              pick_gen;
  logic       [     GEN_W-1:0]              t2_gen;
  logic                                     t2_valid;
  trk_idx_t                                 t2_trk;
  logic                                     t2_owed;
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
  logic                                     q_valid;
  trk_idx_t                                 q_trk;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                                   q_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     q_clash;
  logic                                     q_done;
  logic                                     q_retry;
  logic                                     q_late_done;
  logic                                     q_late;
  entry_t                                   q_next;
  entry_t                                   q_upd_r;
  logic                                     qend_valid_r;
  trk_idx_t                                 qend_trk_r;
  logic                                     qend_late_r;
  logic                                     q_data_stray;

  // result queue and output
  logic       [RES_PUSHES-1:0]              res_push;
  res_t       [RES_PUSHES-1:0]              res_in;
  logic       [           2:0]              res_inflight;
  logic       [ RES_CNT_W-1:0]              res_count;
  logic       [   NUM_TRK-1:0]              pend_late;
  logic                                     out_quiet;
  logic                                     issued_valid_r;
  trk_idx_t                                 issued_trk_r;

  // error events
  logic       [           1:0]              stray_new;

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
                                    entry_t t_val, entry_t q_val);
    entry_t value;
    value = read;
    if (wr.accept && hit.accept) value = '{busy: 1'b1, default: 1'b0};
    if (wr.issue && hit.issue) value.live = 1'b1;
    if (wr.resp && hit.resp) value = c_val;
    if (wr.data && hit.data) value = d_val;
    if (wr.timer && hit.timer) value = t_val;
    if (wr.qend && hit.qend) value = q_val;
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
    q_upd_r    <= q_next;
    acc_gen_r  <= new_osnp.tag.gen;
    acc_kind_r <= i_req.kind;
    if (i_cresp_valid) begin
      c_rd_r      <= entry_r[IDX_W'(c_in_idx)];
      c_gen_eq_r  <= gen_r[IDX_W'(c_in_idx)] == i_cresp.tag.gen;
      c_kind_rd_r <= kind_r[IDX_W'(c_in_idx)];
      c_hit_r     <= hits(c_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk, q_trk);
    end
    if (i_sdata_valid) begin
      d_rd_r     <= entry_r[IDX_W'(d_in_idx)];
      d_gen_eq_r <= gen_r[IDX_W'(d_in_idx)] == i_sdata.tag.gen;
      d_hit_r    <= hits(d_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk, q_trk);
    end
    t_rd_r     <= entry_r[IDX_W'(t_in_idx)];
    t_gen_eq_r <= gen_r[IDX_W'(t_in_idx)] == pick_gen;
    t_hit_r    <= hits(t_in_idx, i_req.trk, hs_trk, c_idx, d_idx, t2_trk, q_trk);
  end

  // a generation changes only at issue, which leaves its entry not live
  always_comb begin
    c_prev   = replay(c_rd_r, c_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r, q_upd_r);
    d_prev   = replay(d_rd_r, d_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r, q_upd_r);
    t_prev   = replay(t_rd_r, t_hit_r, upd_r, c_upd_r, d_upd_r, t_upd_r, q_upd_r);
    c_gen_ok = (upd_r.accept && c_hit_r.accept) ? (acc_gen_r == cin_r.tag.gen) : c_gen_eq_r;
    d_gen_ok = (upd_r.accept && d_hit_r.accept) ? (acc_gen_r == din_r.tag.gen) : d_gen_eq_r;
    t_gen_ok = (upd_r.accept && t_hit_r.accept) ? (acc_gen_r == t2_gen) : t_gen_eq_r;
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

  // timer scan and quarantine end pick

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      live_vec[i] = entry_r[i].live;
      quar_vec[i] = entry_r[i].quar;
      owed_vec[i] = entry_r[i].owed;
    end
  end

  bhm_snp_tmr #(
      .ENTRIES(NUM_TRK),
      .SCAN_W (SCAN_W),
      .STAMP_W(STAMP_W)
  ) u_tmr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_live      (live_vec),
      .i_quar      (quar_vec),
      .i_owed      (owed_vec),
      .i_gen       (gen_r),
      .i_timer_room(timer_room),
      .i_handshake (handshake),
      .i_hs_trk    (hs_trk),
      .i_hs_timeout(out_tmo_r),
      .o_pick_trk  (t_in_idx),
      .o_pick_gen  (pick_gen),
      .o_t2_valid  (t2_valid),
      .o_t2_trk    (t2_trk),
      .o_t2_owed   (t2_owed),
      .o_t2_gen    (t2_gen),
      .o_now       (now),
      .i_q_retry   (q_retry),
      .o_q_valid   (q_valid),
      .o_q_trk     (q_trk)
  );

  // the picked end is applied from the registered entry. a response or data beat of its tracker
  // in decode in this cycle, or a timer event that queues its owed TIMEOUT, sends it back to wait.
  // the raw tags are compared, because a tag out of range never names a picked tracker
  assign q_entry      = entry_r[IDX_W'(q_trk)];
  assign q_clash      = (cin_valid_r && cin_r.tag.trk == q_trk) ||
                        (din_valid_r && din_r.tag.trk == q_trk) ||
                        (t2_valid && t2_owed && t2_trk == q_trk);
  assign q_done       = q_valid && q_entry.quar && !q_clash;
  assign q_retry      = q_valid && q_entry.quar && !q_done;
  assign q_late_done  = q_entry.rsp && q_entry.modified && q_entry.data;
  assign q_data_stray = q_done && q_entry.data && !q_entry.rsp;

  // an end may pass its tracker's TIMEOUT and LATE_MOD results. an entry that still owes its
  // TIMEOUT keeps the owed result and any late MODIFIED for the timer, and is freed when they
  // are queued. the end tells the tracker whether a LATE_MOD is still on its way
  assign q_late = pend_late[IDX_W'(q_trk)] || (q_entry.owed && q_late_done);

  always_comb begin
    q_next = '0;
    if (q_entry.owed) begin
      q_next.busy     = 1'b1;
      q_next.owed     = 1'b1;
      q_next.rsp      = q_entry.rsp;
      q_next.modified = q_entry.modified;
      q_next.data     = q_entry.data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) qend_valid_r <= 1'b0;
    else qend_valid_r <= q_done;
  end

  always_ff @(posedge i_clk) begin
    qend_trk_r  <= q_trk;
    qend_late_r <= q_late;
  end

  assign o_qend_valid = qend_valid_r;
  assign o_qend_trk   = qend_trk_r;
  assign o_qend_late  = qend_late_r;

  // timer events. a picked entry may have been answered, or freed and issued again, since its
  // group was scanned, so its generation and state are checked again here. a timer event that meets
  // a response or data beat of its tracker is dropped and found again by the next scan, so a
  // complete answer in that cycle beats the timeout.
  // a timeout is declared whether or not the result queue has room. without room its result
  // is owed and queued by a later scan, together with a late MODIFIED that completed meanwhile,
  // so a stalled error channel never delays the declaration
  assign t_base = t_prev;
  assign t_clash = (c_take && (c_idx == t2_trk)) || (d_take && (d_idx == t2_trk));

  assign t_late_done = t_base.rsp && t_base.modified && t_base.data;
  assign t_valid = t2_valid && !t_clash && t_gen_ok;
  assign t_declare = t_valid && !t2_owed && t_base.live && !t_base.quar;
  assign t_owed_push = t_valid && t2_owed && t_base.owed && timer_room;
  assign t_timeout = (t_declare && timer_room) || t_owed_push;
  assign t_late_push = t_owed_push && t_late_done;
  assign t_write = t_declare || t_owed_push;

  always_comb begin
    t_next = t_base;
    t_res  = '{trk: t2_trk, kind: SRES_TIMEOUT, err: 1'b1};
    if (t_declare) begin
      t_next.quar = 1'b1;
      t_next.owed = !timer_room;
    end else if (t_owed_push) begin
      t_next.owed = 1'b0;
      if (!t_base.quar) t_next = '0;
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
        if (q_done && (32'(q_trk) == i)) entry_r[i] <= q_next;
        if (c_take && (32'(c_idx) == i)) entry_r[i] <= c_next;
        if (d_take && (32'(d_idx) == i)) entry_r[i] <= d_next;
        if (t_write && (32'(t2_trk) == i)) entry_r[i] <= t_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (accept && (32'(i_req.trk) == i)) kind_r[i] <= i_req.kind;
    end
  end

  // result queue, lanes in the order results must reach the tracker

  assign res_push[0] = c_push;
  assign res_in[0] = c_res;
  assign res_push[1] = d_push;
  assign res_in[1] = d_res;
  assign res_push[2] = t_timeout;
  assign res_in[2] = t_res;
  assign res_push[3] = t_late_push;
  assign res_in[3] = '{trk: t2_trk, kind: SRES_LATE_MOD, err: 1'b0};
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

  assign stray_new = 2'(c_stray) + 2'(c_data_stray) + 2'(d_stray) + 2'(q_data_stray);

  bhm_snp_out #(
      .SLICE     (SLICE),
      .ENTRIES   (NUM_TRK),
      .RES_DEPTH (RES_DEPTH),
      .RES_PUSHES(RES_PUSHES)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (res_push),
      .i_res         (res_in),
      .o_res_count   (res_count),
      .o_res_inflight(res_inflight),
      .o_pend_late   (pend_late),
      .i_addr_wr     (accept),
      .i_addr_trk    (IDX_W'(i_req.trk)),
      .i_addr        (i_req.addr),
      .i_data_wr     (d_take),
      .i_data_trk    (IDX_W'(d_idx)),
      .i_data        (din_r.data),
      .i_poison      (din_r.poison),
      .o_rsp_valid   (o_rsp_valid),
      .o_rsp         (o_rsp),
      .i_stray_new   (stray_new),
      .i_illegal_new (c_illegal),
      .o_err_valid   (o_err_valid),
      .i_err_ready   (i_err_ready),
      .o_err         (o_err),
      .o_quiet       (out_quiet)
  );

  // the issue report has its own channel and goes out in the cycle after the handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issued_valid_r <= 1'b0;
    else issued_valid_r <= handshake;
  end

  always_ff @(posedge i_clk) begin
    if (handshake) issued_trk_r <= hs_trk;
  end

  assign o_issued_valid = issued_valid_r;
  assign o_issued_trk   = issued_trk_r;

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
      idle_r <= !any_busy && !out_valid_r && !skid_valid_r && out_quiet && !q_valid && !qend_valid_r
                && !issued_valid_r && !cin_valid_r && !din_valid_r;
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
  logic [NUM_TRK-1:0] ended_r;
  logic [NUM_TRK-1:0] late_due_r;
  logic               late_out;

  always_ff @(posedge i_clk) begin
    if (handshake) stamp_r[IDX_W'(hs_trk)] <= now;
  end

  // ends sent and the LATE_MOD results they announced, per tracker
  assign late_out = o_rsp_valid && (o_rsp.kind == SRES_LATE_MOD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r    <= '0;
      late_due_r <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (accept && (32'(i_req.trk) == i)) begin
          ended_r[i]    <= 1'b0;
          late_due_r[i] <= 1'b0;
        end else if (qend_valid_r && (32'(qend_trk_r) == i)) begin
          ended_r[i]    <= 1'b1;
          late_due_r[i] <= qend_late_r && !(late_out && (32'(o_rsp.trk) == i));
        end else if (late_out && (32'(o_rsp.trk) == i)) begin
          late_due_r[i] <= 1'b0;
        end
      end
    end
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
  a_hs_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handshake |-> entry_r[IDX_W'(hs_trk)].busy && !entry_r[IDX_W'(hs_trk)].live)
  else $error("osnp handshake for a tracker not waiting to issue");
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_used <= CREDIT_W'(RES_DEPTH))
  else $error("result queue credit exceeded");
  a_late_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_out |-> !ended_r[IDX_W'(o_rsp.trk)] || late_due_r[IDX_W'(o_rsp.trk)])
  else $error("LATE_MOD after a quarantine end that did not announce it");
  a_late_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !late_due_r[IDX_W'(i_req.trk)])
  else $error("snoop issued before the LATE_MOD its quarantine end announced");
  a_qend_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    qend_valid_r && late_out && o_rsp.trk == qend_trk_r |-> qend_late_r)
  else $error("quarantine end beside its own LATE_MOD without the late flag");
  a_quar_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    q_done |-> (now - stamp_r[IDX_W'(q_trk)]) > STAMP_W'(RESP_BOUND))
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
