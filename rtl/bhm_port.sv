module bhm_port
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // axi slave
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [    ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [AXI_SIZE_W-1:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic [  AXUSER_W-1:0] i_awuser,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [    DATA_W-1:0] i_wdata,
    input  logic [    STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [    ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [AXI_SIZE_W-1:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic [  AXUSER_W-1:0] i_aruser,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [    DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic [   RUSER_W-1:0] o_ruser,

    // ordering unit
    output logic       o_ord_alloc_valid,
    output ord_alloc_t o_ord_alloc,
    output logic       o_ord_bval_valid,
    output ord_bval_t  o_ord_bval,
    input  ord_heads_t i_ord_heads,

    // line requests to the crossbar
    output logic                    o_wline_valid,
    output logic   [   SLICE_W-1:0] o_wline_slice,
    output wline_t                  o_wline,
    input  logic   [NUM_SLICES-1:0] i_wline_credit,
    output logic                    o_rline_valid,
    output logic   [   SLICE_W-1:0] o_rline_slice,
    output rline_t                  o_rline,
    input  logic   [NUM_SLICES-1:0] i_rline_credit,

    // write line completions
    input logic  i_wcpl_valid,
    input wcpl_t i_wcpl,

    // read return unit
    input  logic                       i_rd_alloc_ready,
    input  logic        [RD_IDX_W-1:0] i_rd_alloc_idx,
    output logic                       o_rd_alloc_valid,
    output rd_alloc_t                  o_rd_alloc,
    input  logic                       i_rd_deliver_valid,
    output logic                       o_rd_deliver_ready,
    input  rd_deliver_t                i_rd_deliver,

    // status
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_evt_t   o_err,
    output port_perf_t o_perf,
    output logic       o_idle
);

  localparam int COUNT_W = 3;
  localparam int NUM_SRC = 3;
  localparam int ERR_DEPTH = 4;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);

  ord_heads_t                  heads_r;

  // aw to the rest of the write side
  logic                        table_full;
  burst_tag_t                  table_tag;
  logic                        cpl_busy;
  seq_t                        cpl_free;
  logic                        table_alloc;
  axi_id_t                     table_id;
  seq_t                        table_base;
  line_count_t                 table_lines;
  axi_resp_e                   table_resp;
  logic                        ctx_ready;
  logic                        ctx_valid;
  wctx_t                       ctx;
  logic                        wdone_valid;
  burst_tag_t                  wdone_tag;
  logic                        sent_valid;
  logic        [ORD_IDX_W-1:0] sent_seq;
  burst_tag_t                  sent_tag;

  // write tail for the read ordering point
  logic                        aw_hs;
  logic        [  COUNT_W-1:0] aw_hs_count;
  logic        [  COUNT_W-1:0] alloc_count;
  seq_t                        tail;
  logic                        rd_wait;
  seq_t                        rd_point;

  // read side
  logic                        state_valid;
  burst_tag_t                  state_tag;
  rstate_t                     state;
  logic                        tag_free_valid;
  burst_tag_t                  tag_free;
  logic                        stash_free_valid;
  stash_idx_t                  stash_free;

  // error events
  logic        [  NUM_SRC-1:0] src_valid;
  logic        [  NUM_SRC-1:0] src_ready;
  err_evt_t    [  NUM_SRC-1:0] src_err;
  logic        [  NUM_SRC-1:0] grant;
  logic        [          1:0] grant_idx;
  logic                        grant_valid;
  logic                        evt_full;
  logic                        evt_empty;
  err_evt_t                    evt_head;
  logic        [ERR_CNT_W-1:0] evt_count;
  logic                        evt_pop;
  logic                        err_valid_r;
  err_evt_t                    err_r;

  // status
  logic        [          4:0] idle;
  port_perf_t                  perf_r;
  logic                        idle_r;

  // ordering heads through one register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      heads_r <= '0;
    end else begin
      heads_r <= i_ord_heads;
    end
  end

  bhm_port_aw #(
      .PORT   (PORT),
      .COUNT_W(COUNT_W)
  ) u_aw (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_windows        (i_cfg.windows),
      .i_mode           (i_cfg.ord_mode[PORT]),
      .i_poison_fatal   (i_cfg.poison_fatal),
      .i_timeout        (i_cfg.timeout),
      .i_drain          (i_cfg.drain_req),
      .i_awvalid        (i_awvalid),
      .o_awready        (o_awready),
      .i_awid           (i_awid),
      .i_awaddr         (i_awaddr),
      .i_awlen          (i_awlen),
      .i_awsize         (i_awsize),
      .i_awburst        (i_awburst),
      .i_awlock         (i_awlock),
      .i_awuser         (i_awuser),
      .o_ord_alloc_valid(o_ord_alloc_valid),
      .o_ord_alloc      (o_ord_alloc),
      .i_head           (heads_r.head),
      .i_table_full     (table_full),
      .i_table_tag      (table_tag),
      .i_cpl_busy       (cpl_busy),
      .i_cpl_free       (cpl_free),
      .o_table_alloc    (table_alloc),
      .o_table_id       (table_id),
      .o_table_base     (table_base),
      .o_table_lines    (table_lines),
      .o_table_resp     (table_resp),
      .i_ctx_ready      (ctx_ready),
      .o_ctx_valid      (ctx_valid),
      .o_ctx            (ctx),
      .o_aw_hs          (aw_hs),
      .o_hs_count       (aw_hs_count),
      .o_alloc_count    (alloc_count),
      .o_tail           (tail),
      .i_rd_wait        (rd_wait),
      .i_rd_point       (rd_point),
      .o_err_valid      (src_valid[0]),
      .i_err_ready      (src_ready[0]),
      .o_err            (src_err[0]),
      .o_idle           (idle[0])
  );

  bhm_port_w #(
      .PORT(PORT)
  ) u_w (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wvalid        (i_wvalid),
      .o_wready        (o_wready),
      .i_wdata         (i_wdata),
      .i_wstrb         (i_wstrb),
      .i_wlast         (i_wlast),
      .i_ctx_valid     (ctx_valid),
      .i_ctx           (ctx),
      .o_ctx_ready     (ctx_ready),
      .o_ord_bval_valid(o_ord_bval_valid),
      .o_ord_bval      (o_ord_bval),
      .o_wline_valid   (o_wline_valid),
      .o_wline_slice   (o_wline_slice),
      .o_wline         (o_wline),
      .i_wline_credit  (i_wline_credit),
      .o_wdone_valid   (wdone_valid),
      .o_wdone_tag     (wdone_tag),
      .o_sent_valid    (sent_valid),
      .o_sent_seq      (sent_seq),
      .o_sent_tag      (sent_tag),
      .o_err_valid     (src_valid[1]),
      .i_err_ready     (src_ready[1]),
      .o_err           (src_err[1]),
      .o_idle          (idle[1])
  );

  bhm_port_b #(
      .PORT(PORT)
  ) u_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(table_alloc),
      .i_alloc_id   (table_id),
      .i_alloc_base (table_base),
      .i_alloc_lines(table_lines),
      .i_alloc_resp (table_resp),
      .o_full       (table_full),
      .o_tag        (table_tag),
      .o_cpl_busy   (cpl_busy),
      .o_cpl_free   (cpl_free),
      .i_wdone_valid(wdone_valid),
      .i_wdone_tag  (wdone_tag),
      .i_sent_valid (sent_valid),
      .i_sent_seq   (sent_seq),
      .i_sent_tag   (sent_tag),
      .i_wcpl_valid (i_wcpl_valid),
      .i_wcpl       (i_wcpl),
      .o_bvalid     (o_bvalid),
      .i_bready     (i_bready),
      .o_bid        (o_bid),
      .o_bresp      (o_bresp),
      .o_idle       (idle[2])
  );

  bhm_port_ar #(
      .PORT   (PORT),
      .COUNT_W(COUNT_W)
  ) u_ar (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_windows         (i_cfg.windows),
      .i_mode            (i_cfg.ord_mode[PORT]),
      .i_spec_en         (i_cfg.spec_en),
      .i_poison_fatal    (i_cfg.poison_fatal),
      .i_timeout         (i_cfg.timeout),
      .i_drain           (i_cfg.drain_req),
      .i_arvalid         (i_arvalid),
      .o_arready         (o_arready),
      .i_arid            (i_arid),
      .i_araddr          (i_araddr),
      .i_arlen           (i_arlen),
      .i_arsize          (i_arsize),
      .i_arburst         (i_arburst),
      .i_arlock          (i_arlock),
      .i_aruser          (i_aruser),
      .i_aw_hs           (aw_hs),
      .i_aw_hs_count     (aw_hs_count),
      .i_alloc_count     (alloc_count),
      .i_tail            (tail),
      .i_heads           (heads_r),
      .o_rd_wait         (rd_wait),
      .o_rd_point        (rd_point),
      .i_rd_alloc_ready  (i_rd_alloc_ready),
      .i_rd_alloc_idx    (i_rd_alloc_idx),
      .o_rd_alloc_valid  (o_rd_alloc_valid),
      .o_rd_alloc        (o_rd_alloc),
      .o_rline_valid     (o_rline_valid),
      .o_rline_slice     (o_rline_slice),
      .o_rline           (o_rline),
      .i_rline_credit    (i_rline_credit),
      .o_state_valid     (state_valid),
      .o_state_tag       (state_tag),
      .o_state           (state),
      .i_tag_free_valid  (tag_free_valid),
      .i_tag_free        (tag_free),
      .i_stash_free_valid(stash_free_valid),
      .i_stash_free      (stash_free),
      .o_err_valid       (src_valid[2]),
      .i_err_ready       (src_ready[2]),
      .o_err             (src_err[2]),
      .o_idle            (idle[3])
  );

  bhm_port_r u_r (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_deliver_valid(i_rd_deliver_valid),
      .o_rd_deliver_ready(o_rd_deliver_ready),
      .i_rd_deliver      (i_rd_deliver),
      .i_state_valid     (state_valid),
      .i_state_tag       (state_tag),
      .i_state           (state),
      .o_tag_free_valid  (tag_free_valid),
      .o_tag_free        (tag_free),
      .o_stash_free_valid(stash_free_valid),
      .o_stash_free      (stash_free),
      .o_rvalid          (o_rvalid),
      .i_rready          (i_rready),
      .o_rid             (o_rid),
      .o_rdata           (o_rdata),
      .o_rresp           (o_rresp),
      .o_rlast           (o_rlast),
      .o_ruser           (o_ruser),
      .o_idle            (idle[4])
  );

  // error events, one per cycle into a small queue that stalls its sources when full
  bhm_rr_arb #(
      .N(NUM_SRC)
  ) u_err_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (src_valid),
      .i_advance  (!evt_full),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign src_ready = evt_full ? '0 : grant;

  bhm_fifo #(
      .WIDTH($bits(err_evt_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (grant_valid && !evt_full),
      .i_data (src_err[grant_idx]),
      .o_full (evt_full),
      .i_pop  (evt_pop),
      .o_data (evt_head),
      .o_empty(evt_empty),
      .o_count(evt_count)
  );

  assign evt_pop = !evt_empty && (!err_valid_r || i_err_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else if (!err_valid_r || i_err_ready) begin
      err_valid_r <= !evt_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evt_pop) begin
      err_r <= evt_head;
    end
  end

  // status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perf_r <= '0;
      idle_r <= 1'b0;
    end else begin
      perf_r.wr_burst <= i_awvalid && o_awready;
      perf_r.rd_burst <= i_arvalid && o_arready;
      perf_r.wr_line  <= o_wline_valid;
      perf_r.rd_line  <= o_rline_valid;
      idle_r          <= (&idle) && !err_valid_r && evt_empty;
    end
  end

  // valids are low for the whole reset, its first cycle included
  assign o_err_valid = err_valid_r && i_rst_n;
  assign o_err       = err_r;
  assign o_perf      = perf_r;
  assign o_idle      = idle_r;

`ifndef SYNTHESIS
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("error record changed while waiting");
  a_err_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(evt_count) <= ERR_DEPTH)
  else $error("error queue count out of range");
  // the sampled request is qualified with reset, because after a one-cycle reset $past still
  // returns the register contents from before it
  a_aw_stall_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_cfg.drain_req
  ) |-> !o_awready && !o_arready)
  else $error("new burst accepted while draining");
  a_wline_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wline_valid |-> o_wline_slice == slice_of(
      o_wline.addr
  ))
  else $error("write line sent to the wrong slice");
  a_rline_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rline_valid |-> o_rline_slice == slice_of(
      o_rline.addr
  ))
  else $error("read line sent to the wrong slice");
  a_rd_alloc_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_alloc_valid |-> !seq_before(
      tail, o_rd_alloc.point
  ))
  else $error("read ordering point ahead of the write tail");
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awaddr
  ) && $stable(
      i_awlen
  ))
  else $error("aw dropped or changed before its handshake");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wlast
  ) && $stable(
      i_wstrb
  ))
  else $error("w dropped or changed before its handshake");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ) && $stable(
      i_arlen
  ))
  else $error("ar dropped or changed before its handshake");
  a_deliver_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_deliver_valid && !o_rd_deliver_ready |=> i_rd_deliver_valid && $stable(
      i_rd_deliver
  ))
  else $error("delivered line dropped or changed before its handshake");
  a_wline_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wline_valid |-> o_wline.port == PORT_W'(PORT))
  else $error("write line tagged with another port");
`endif

endmodule
