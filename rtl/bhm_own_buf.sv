module bhm_own_buf
  import bhm_pkg::*;
  import bhm_trk_pkg::*;
#(
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // buffer writes; the metadata of the write line is kept by bhm_own
    input  logic                     i_wa_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wr_alloc_t                i_wa,
    input  logic                     i_snp_rsp_valid,
    input  snp_rsp_t                 i_snp_rsp,
    input  logic                     i_mrd_rsp_valid,
    input  mrd_rsp_t                 i_mrd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_keep_valid,
    input  logic      [RD_TRK_W-1:0] i_keep_r,

    // memory writes
    input  logic     i_cmd_valid,
    output logic     o_cmd_ready,
    input  mwr_cmd_t i_cmd,
    input  logic     i_rbuf_cmd,
    input  trk_idx_t i_rbuf_trk,
    output logic     o_mwr_valid,
    input  logic     i_mwr_ready,
    output mwr_req_t o_mwr,

    // pull answers
    input  logic    i_pd_valid,
    input  pd_cmd_t i_pd,
    output logic    o_pdata_valid,
    input  logic    i_pdata_ready,
    output pdata_t  o_pdata,
    output logic    o_pd_credit,
    output logic    o_pd_read,
    output logic [RD_TRK_W-1:0] o_pd_read_r,

    output logic o_idle
);

  localparam int ENTRY_W = DATA_W + STRB_W;
  localparam int RD_AW = $clog2(RD_TRK);
  localparam int WR_AW = $clog2(WR_TRK);

  typedef struct packed {
    logic [RD_TRK_W-1:0] r;
    line_mask_t          poison;
    line_data_t          data;
  } keep_t;

  // rams
  logic rs_we, rm_we, rb_re, wb_re, fb_we, fb_re;
  logic [RD_AW-1:0] rs_waddr, rm_waddr, rb_raddr;
  logic [WR_AW-1:0] wb_raddr, fb_waddr, fb_raddr;
  logic [ENTRY_W-1:0] rs_wdata, rm_wdata, fb_wdata;
  logic [ENTRY_W-1:0] rs_rdata, rm_rdata, rb_rdata, wb_rdata, fb_rdata;

  // the read buffer is two banks, snoop data and memory data, because neither input can wait.
  // both banks are read together and the bank flag of the entry picks the line
  bhm_ram_1r1w #(
      .DEPTH(RD_TRK),
      .WIDTH(ENTRY_W)
  ) u_rbuf_snp (
      .i_clk    (i_clk),
      .i_wr_en  (rs_we),
      .i_wr_addr(rs_waddr),
      .i_wr_data(rs_wdata),
      .i_rd_en  (rb_re),
      .i_rd_addr(rb_raddr),
      .o_rd_data(rs_rdata)
  );

  bhm_ram_1r1w #(
      .DEPTH(RD_TRK),
      .WIDTH(ENTRY_W)
  ) u_rbuf_mem (
      .i_clk    (i_clk),
      .i_wr_en  (rm_we),
      .i_wr_addr(rm_waddr),
      .i_wr_data(rm_wdata),
      .i_rd_en  (rb_re),
      .i_rd_addr(rb_raddr),
      .o_rd_data(rm_rdata)
  );

  bhm_ram_1r1w #(
      .DEPTH(WR_TRK),
      .WIDTH(ENTRY_W)
  ) u_wbuf (
      .i_clk    (i_clk),
      .i_wr_en  (i_wa_valid),
      .i_wr_addr(WR_AW'(i_wa.w)),
      .i_wr_data({i_wa.strb, i_wa.data}),
      .i_rd_en  (wb_re),
      .i_rd_addr(wb_raddr),
      .o_rd_data(wb_rdata)
  );

  bhm_ram_1r1w #(
      .DEPTH(WR_TRK),
      .WIDTH(ENTRY_W)
  ) u_fbuf (
      .i_clk    (i_clk),
      .i_wr_en  (fb_we),
      .i_wr_addr(fb_waddr),
      .i_wr_data(fb_wdata),
      .i_rd_en  (fb_re),
      .i_rd_addr(fb_raddr),
      .o_rd_data(fb_rdata)
  );

  // snoop data for read and write trackers
  logic snp_data;
  logic snp_rd;
  assign snp_data = i_snp_rsp_valid &&
                    (i_snp_rsp.kind == SRES_MODIFIED || i_snp_rsp.kind == SRES_LATE_MOD);
  assign snp_rd = i_snp_rsp.trk < trk_idx_t'(RD_TRK);
  assign fb_we = snp_data && !snp_rd;
  assign fb_waddr = WR_AW'(i_snp_rsp.trk - trk_idx_t'(RD_TRK));
  assign fb_wdata = {i_snp_rsp.poison, i_snp_rsp.data};

  // memory data waits one cycle for the keep decision
  logic  mrd_v_r;
  keep_t mrd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrd_v_r <= 1'b0;
    end else begin
      mrd_v_r <= i_mrd_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mrd_r.r      <= RD_TRK_W'(i_mrd_rsp.trk);
    mrd_r.poison <= i_mrd_rsp.poison;
    mrd_r.data   <= i_mrd_rsp.data;
  end

  // read buffer writes. a MODIFIED line in the keep cycle of its own memory data drops the memory
  // data, and the later of the two writes of a tracker sets its bank flag
  logic              keep_now;
  logic [RD_TRK-1:0] rb_snp_r;
  logic              rb_snp_sel_r;

  assign keep_now = i_keep_valid && mrd_v_r &&
                    !(snp_data && snp_rd && RD_TRK_W'(i_snp_rsp.trk) == mrd_r.r);

  assign rs_we    = snp_data && snp_rd;
  assign rs_waddr = RD_AW'(i_snp_rsp.trk);
  assign rs_wdata = {i_snp_rsp.poison, i_snp_rsp.data};
  assign rm_we    = keep_now;
  assign rm_waddr = RD_AW'(mrd_r.r);
  assign rm_wdata = {mrd_r.poison, mrd_r.data};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_snp_r <= '0;
    end else begin
      if (rm_we) rb_snp_r[rm_waddr] <= 1'b0;
      if (rs_we) rb_snp_r[rs_waddr] <= 1'b1;
    end
  end

  // pull answers: every answer in flight has a credit in the tracker, and the output register
  // with the answer queue behind it holds them all, so neither the command queue nor the
  // direct answers need a room check. the queue keeps its lines and their tags in two arrays,
  // which keeps each of them under the flop limit
  localparam int ANS_DEPTH = PD_SLOTS - 1;
  localparam int ANS_W = $clog2(ANS_DEPTH);

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [RD_IDX_W-1:0] rd_idx;
    logic                refetch;
    axi_resp_e           resp;
  } ans_tag_t;

  typedef struct packed {
    line_mask_t poison;
    line_data_t data;
  } ans_line_t;

  logic                   pd_empty;
  logic                   pd_take;
  logic                   pd_read;
  logic                   pd_pending;
  logic                   rbuf_first;
  // direct answers bypass the queue, so its direct flag is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  pd_cmd_t                pd_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   p2_v_r;
  logic    [  PORT_W-1:0] p2_port_r;
  logic    [RD_IDX_W-1:0] p2_rd_idx_r;
  logic                   p2_refetch_r;
  axi_resp_e              p2_resp_r;
  logic                   p2_read_r;
  logic                   dir_v;
  pdata_t                 dir_new;
  pdata_t                 po_new;
  logic                   po_hs;
  logic                   po_load;
  ans_tag_t               ans_tag_r   [ANS_DEPTH];
  ans_line_t              ans_line_r  [ANS_DEPTH];
  logic    [   ANS_W-1:0] ans_wp_r;
  logic    [   ANS_W-1:0] ans_rp_r;
  logic    [     ANS_W:0] ans_count_r;
  logic                   ans_pop;
  logic    [         1:0] ans_push;
  pdata_t                 ans_first;
  pdata_t                 ans_second;
  logic    [   ANS_W-1:0] ans_wp_nxt;
  logic    [   ANS_W-1:0] ans_wp2_nxt;

  bhm_fifo #(
      .WIDTH($bits(pd_cmd_t)),
      .DEPTH(PD_SLOTS)
  ) u_pd_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pd_valid && !i_pd.direct),
      .i_data (i_pd),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop  (pd_take),
      .o_data (pd_head),
      .o_empty(pd_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the queue head waits while the memory data of its read is in the keep register
  assign pd_pending = mrd_v_r && mrd_r.r == pd_head.r;

  assign pd_take = !pd_empty && !pd_pending && !(pd_read && rbuf_first);
  assign pd_read = !pd_head.refetch && pd_head.resp == RESP_OKAY;
  assign dir_v   = i_pd_valid && i_pd.direct;
  assign po_hs   = o_pdata_valid && i_pdata_ready;
  assign po_load = !o_pdata_valid || po_hs;

  // the flag is looked up at both read addresses, which are registers, ahead of the late pick
  // between them. it is sampled with the read, so a write in the read cycle leaves flag and line
  // both old
  logic flag_cmd, flag_pd;

  assign flag_cmd = rb_snp_r[RD_AW'(i_rbuf_trk)];
  assign flag_pd  = rb_snp_r[RD_AW'(pd_head.r)];

  always_ff @(posedge i_clk) begin
    if (rb_re) rb_snp_sel_r <= rbuf_first ? flag_cmd : flag_pd;
  end

  assign rb_rdata = rb_snp_sel_r ? rs_rdata : rm_rdata;

  always_comb begin
    po_new.port    = p2_port_r;
    po_new.rd_idx  = p2_rd_idx_r;
    po_new.refetch = p2_refetch_r;
    po_new.resp    = p2_resp_r;
    po_new.poison  = p2_read_r ? rb_rdata[ENTRY_W-1:DATA_W] : '0;
    po_new.data    = p2_read_r ? rb_rdata[DATA_W-1:0] : '0;

    dir_new.port    = i_pd.port;
    dir_new.rd_idx  = i_pd.rd_idx;
    dir_new.refetch = i_pd.refetch;
    dir_new.resp    = i_pd.resp;
    dir_new.poison  = (!i_pd.refetch && i_pd.resp == RESP_OKAY) ? mrd_r.poison : '0;
    dir_new.data    = (!i_pd.refetch && i_pd.resp == RESP_OKAY) ? mrd_r.data : '0;
  end

  // up to two answers arrive in a cycle, the read buffer one and the direct one. the output
  // register takes the oldest queued answer, else the first arrival, and the rest is queued
  assign ans_wp_nxt = ans_wp_r == ANS_W'(ANS_DEPTH - 1) ? '0 : ans_wp_r + 1'b1;
  assign ans_wp2_nxt = ans_wp_nxt == ANS_W'(ANS_DEPTH - 1) ? '0 : ans_wp_nxt + 1'b1;

  always_comb begin
    ans_first  = p2_v_r ? po_new : dir_new;
    ans_second = dir_new;
    ans_pop    = po_load && ans_count_r != '0;
    ans_push   = 2'(p2_v_r) + 2'(dir_v);
    if (po_load && ans_count_r == '0 && ans_push != '0) begin
      ans_push  = ans_push - 2'd1;
      ans_first = dir_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_v_r        <= 1'b0;
      o_pdata_valid <= 1'b0;
      o_pd_credit   <= 1'b0;
      o_pd_read     <= 1'b0;
      ans_wp_r      <= '0;
      ans_rp_r      <= '0;
      ans_count_r   <= '0;
    end else begin
      p2_v_r      <= pd_take;
      o_pd_credit <= po_hs;
      o_pd_read   <= pd_take;
      if (po_load) o_pdata_valid <= ans_count_r != '0 || p2_v_r || dir_v;
      if (ans_push == 2'd1) ans_wp_r <= ans_wp_nxt;
      if (ans_push == 2'd2) ans_wp_r <= ans_wp2_nxt;
      if (ans_pop) ans_rp_r <= ans_rp_r == ANS_W'(ANS_DEPTH - 1) ? '0 : ans_rp_r + 1'b1;
      ans_count_r <= ans_count_r + (ANS_W + 1)'(ans_push) - (ANS_W + 1)'(ans_pop);
    end
  end

  // a queued answer has left the read buffer, so the tracker may return to the pool
  always_ff @(posedge i_clk) begin
    if (pd_take) o_pd_read_r <= pd_head.r;
  end

  always_ff @(posedge i_clk) begin
    p2_port_r    <= pd_head.port;
    p2_rd_idx_r  <= pd_head.rd_idx;
    p2_refetch_r <= pd_head.refetch;
    p2_resp_r    <= pd_head.resp;
    p2_read_r    <= pd_read;
    if (po_load) begin
      if (ans_count_r != '0) o_pdata <= {ans_tag_r[ans_rp_r], ans_line_r[ans_rp_r]};
      else if (p2_v_r) o_pdata <= po_new;
      else if (dir_v) o_pdata <= dir_new;
    end
    if (ans_push != '0) begin
      ans_tag_r[ans_wp_r]  <= {ans_first.port, ans_first.rd_idx, ans_first.refetch, ans_first.resp};
      ans_line_r[ans_wp_r] <= {ans_first.poison, ans_first.data};
    end
    if (ans_push == 2'd2) begin
      ans_tag_r[ans_wp_nxt]  <= {ans_second.port, ans_second.rd_idx, ans_second.refetch,
                                 ans_second.resp};
      ans_line_r[ans_wp_nxt] <= {ans_second.poison, ans_second.data};
    end
  end

  // memory writes: two slots
  logic             m2_v_r;
  mwr_cmd_t         m2_cmd_r;
  logic             mo_sk_v_r;
  mwr_req_t         mo_sk_r;
  mwr_req_t         mo_new;
  logic             mo_hs;
  logic       [1:0] mo_used;
  logic             cmd_take;
  line_mask_t       strb_w;
  line_data_t       bytes_w;

  assign mo_hs       = o_mwr_valid && i_mwr_ready;
  assign mo_used     = 2'(o_mwr_valid) + 2'(mo_sk_v_r) + 2'(m2_v_r) - 2'(mo_hs);
  // a refresh write takes the read buffer port ahead of the answers, because a read answered
  // from memory data and an inbound snoop both wait for its data handshake
  assign o_cmd_ready = mo_used < 2'd2;
  assign rbuf_first  = i_rbuf_cmd && o_cmd_ready;
  assign cmd_take    = i_cmd_valid && o_cmd_ready;

  // a read buffer command is always a registered one, so its address bypasses the command mux
  // and keeps the commit pick off the register file address
  always_comb begin
    rb_re    = (pd_take && pd_read) || rbuf_first;
    rb_raddr = rbuf_first ? RD_AW'(i_rbuf_trk) : RD_AW'(pd_head.r);
    wb_re    = cmd_take && i_cmd.src == MSRC_WBUF;
    wb_raddr = WR_AW'(i_cmd.trk - trk_idx_t'(RD_TRK));
    fb_re    = cmd_take && (i_cmd.src == MSRC_FBUF || (i_cmd.src == MSRC_WBUF && i_cmd.held));
    fb_raddr = WR_AW'(i_cmd.trk - trk_idx_t'(RD_TRK));
  end

  // merge of the device bytes over a held cpu line
  always_comb begin
    strb_w = wb_rdata[ENTRY_W-1:DATA_W];
    for (int b = 0; b < STRB_W; b++) begin
      bytes_w[b*8+:8] = {8{strb_w[b]}};
    end
    mo_new.trk    = m2_cmd_r.trk;
    mo_new.kind   = m2_cmd_r.kind;
    mo_new.urgent = m2_cmd_r.urgent;
    mo_new.addr   = m2_cmd_r.addr;
    unique case (m2_cmd_r.src)
      MSRC_WBUF: begin
        if (m2_cmd_r.full) begin
          mo_new.data   = wb_rdata[DATA_W-1:0];
          mo_new.strb   = '1;
          mo_new.poison = m2_cmd_r.poison ? '1 : '0;
        end else if (m2_cmd_r.held) begin
          mo_new.data   = (wb_rdata[DATA_W-1:0] & bytes_w) | (fb_rdata[DATA_W-1:0] & ~bytes_w);
          mo_new.strb   = '1;
          mo_new.poison = (m2_cmd_r.poison ? strb_w : '0) | (fb_rdata[ENTRY_W-1:DATA_W] & ~strb_w);
        end else begin
          mo_new.data   = wb_rdata[DATA_W-1:0];
          mo_new.strb   = strb_w;
          mo_new.poison = m2_cmd_r.poison ? strb_w : '0;
        end
      end
      MSRC_FBUF: begin
        mo_new.data   = fb_rdata[DATA_W-1:0];
        mo_new.strb   = '1;
        mo_new.poison = fb_rdata[ENTRY_W-1:DATA_W];
      end
      default: begin
        mo_new.data   = rb_rdata[DATA_W-1:0];
        mo_new.strb   = '1;
        mo_new.poison = rb_rdata[ENTRY_W-1:DATA_W];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2_v_r      <= 1'b0;
      mo_sk_v_r   <= 1'b0;
      o_mwr_valid <= 1'b0;
      o_idle      <= 1'b0;
    end else begin
      m2_v_r <= cmd_take;
      if (!o_mwr_valid || mo_hs) begin
        if (mo_sk_v_r) begin
          o_mwr_valid <= 1'b1;
          mo_sk_v_r   <= m2_v_r;
        end else begin
          o_mwr_valid <= m2_v_r;
        end
      end else if (m2_v_r) begin
        mo_sk_v_r <= 1'b1;
      end
      o_idle <= !m2_v_r && !mo_sk_v_r && !o_mwr_valid && !p2_v_r && ans_count_r == '0 &&
                !o_pdata_valid && pd_empty && !mrd_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m2_cmd_r <= i_cmd;
    if (!o_mwr_valid || mo_hs) begin
      if (mo_sk_v_r) begin
        o_mwr <= mo_sk_r;
        if (m2_v_r) mo_sk_r <= mo_new;
      end else begin
        o_mwr <= mo_new;
      end
    end else if (m2_v_r) begin
      mo_sk_r <= mo_new;
    end
  end

`ifndef SYNTHESIS
  a_keep_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_keep_valid |-> mrd_v_r && mrd_r.r == i_keep_r)
  else $error("keep without its memory data");
  a_mwr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mwr_valid && !i_mwr_ready |=> o_mwr_valid && $stable(
      o_mwr
  ))
  else $error("memory write changed while stalled");
  a_pdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pdata_valid && !i_pdata_ready |=> o_pdata_valid && $stable(
      o_pdata
  ))
  else $error("pull answer changed while stalled");
  a_pd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pd_valid && !i_pd.direct |-> !(u_pd_q.o_full && !pd_take))
  else $error("pull answer queue overflow");
  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(ans_count_r) + int'(ans_push) - int'(ans_pop) <= ANS_DEPTH)
  else $error("pull answer queue overflow");
  a_rbuf_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd.src == MSRC_RBUF |-> i_rbuf_cmd && i_rbuf_trk == i_cmd.trk)
  else $error("read buffer command without its registered address");
  a_direct_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dir_v |-> mrd_v_r && mrd_r.r == i_pd.r && keep_now)
  else $error("direct pull answer without its memory data");
`endif

endmodule
