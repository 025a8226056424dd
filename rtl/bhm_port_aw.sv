module bhm_port_aw
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int PORT = 0,
    parameter int COUNT_W = 3
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input window_t   [NUM_WINDOWS-1:0] i_windows,
    input ord_mode_e                   i_mode,
    input logic                        i_poison_fatal,
    input timeout_t                    i_timeout,
    input logic                        i_drain,

    // axi write address
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [    ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [AXI_SIZE_W-1:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic [  AXUSER_W-1:0] i_awuser,

    // ordering unit
    output logic       o_ord_alloc_valid,
    output ord_alloc_t o_ord_alloc,
    input  seq_t       i_head,

    // write burst table
    input  logic        i_table_full,
    input  burst_tag_t  i_table_tag,
    input  logic        i_cpl_busy,
    input  seq_t        i_cpl_free,
    output logic        o_table_alloc,
    output axi_id_t     o_table_id,
    output seq_t        o_table_base,
    output line_count_t o_table_lines,
    output axi_resp_e   o_table_resp,

    // w gatherer
    input  logic  i_ctx_ready,
    output logic  o_ctx_valid,
    output wctx_t o_ctx,

    // read ordering point
    output logic               o_aw_hs,
    output logic [COUNT_W-1:0] o_hs_count,
    output logic [COUNT_W-1:0] o_alloc_count,
    output seq_t               o_tail,
    input  logic               i_rd_wait,
    input  seq_t               i_rd_point,

    // error event
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,

    output logic o_idle
);

  localparam int ROOM_W = SEQ_W + 1;

  // front
  logic                      awready_r;
  logic                      aw_hs;
  ax_req_t                   in_req;
  logic                      skid_valid_r;
  ax_req_t                   skid_req_r;
  logic                      skid_valid_nxt;
  ax_req_t                   src_req;
  logic                      src_valid;

  // decision stage
  logic                      a1_valid_r;
  ax_req_t                   a1_req_r;
  ax_shape_t                 a1_shape_r;
  win_res_t                  a1_win;
  logic                      a1_take;
  err_code_e                 a1_err;
  logic                      a1_fail;
  logic                      a1_snoop;
  line_count_t               a1_lines;
  logic        [ ROOM_W-1:0] used_head;
  logic        [ ROOM_W-1:0] used_cpl;
  logic        [ ROOM_W-1:0] used_rd;
  logic                      room_ok;
  logic                      fire;

  // sequence and counters
  seq_t                      tail_r;
  logic        [COUNT_W-1:0] hs_count_r;
  logic        [COUNT_W-1:0] alloc_count_r;

  // outputs
  logic                      alloc_valid_r;
  ord_alloc_t                alloc_r;
  logic                      err_valid_r;
  err_evt_t                  err_r;

  // request and modes sampled at the handshake
  assign aw_hs = i_awvalid && o_awready;

  always_comb begin
    in_req              = '0;
    in_req.id           = i_awid;
    in_req.addr         = i_awaddr;
    in_req.len          = i_awlen;
    in_req.size         = i_awsize;
    in_req.burst        = i_awburst;
    in_req.lock         = i_awlock;
    in_req.user         = axuser_t'(i_awuser);
    in_req.mode         = i_mode;
    in_req.poison_fatal = i_poison_fatal;
    in_req.timeout      = i_timeout;
  end

  // skid buffer in front of the decision stage
  assign src_valid      = skid_valid_r || aw_hs;
  assign src_req        = skid_valid_r ? skid_req_r : in_req;
  assign a1_take        = !a1_valid_r || fire;
  assign skid_valid_nxt = (skid_valid_r || aw_hs) && !a1_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
      awready_r    <= 1'b1;
    end else begin
      skid_valid_r <= skid_valid_nxt;
      awready_r    <= !skid_valid_nxt && !i_drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs && !skid_valid_r) begin
      skid_req_r <= in_req;
    end
  end

  // no transfer is accepted in reset, and one can be in the first cycle after it
  assign o_awready = awready_r && i_rst_n;

  // window lookup and shape
  bhm_win u_win (
      .i_clk       (i_clk),
      .i_windows   (i_windows),
      .i_load      (src_valid && a1_take),
      .i_page      (src_req.addr[ADDR_W-1:PAGE_OFFSET_W]),
      .o_hit       (a1_win.hit),
      .o_kind      (a1_win.kind),
      .o_ns_honour (a1_win.ns_honour),
      .o_slice_base(a1_win.slice_base)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
    end else if (a1_take) begin
      a1_valid_r <= src_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (src_valid && a1_take) begin
      a1_req_r <= src_req;
      a1_shape_r <= burst_shape(
          src_req.addr[PAGE_OFFSET_W-1:0], src_req.len, src_req.size, src_req.burst
      );
    end
  end

  // checks
  assign a1_err = burst_check(
      a1_shape_r.illegal,
      a1_shape_r.cross_4k,
      a1_win.hit,
      a1_win.kind,
      a1_req_r.burst,
      a1_req_r.lock,
      a1_req_r.user.poison
  );
  assign a1_fail = (a1_err != ERR_NONE) && !(a1_err == ERR_WPOISON && !a1_req_r.poison_fatal);
  assign a1_snoop = (a1_win.kind == WIN_COHERENT) && !(a1_win.ns_honour && a1_req_r.user.ns);
  assign a1_lines = a1_fail ? '0 : a1_shape_r.lines;

  // ordering window room, against the ordering head, the oldest uncompleted line and the
  // oldest held read point; the read term is strict because seq_before reads a distance of
  // exactly ORD_DEPTH as ahead
  assign used_head = ROOM_W'(seq_t'(tail_r - i_head));
  assign used_cpl = i_cpl_busy ? ROOM_W'(seq_t'(tail_r - i_cpl_free)) : '0;
  assign used_rd = i_rd_wait ? ROOM_W'(seq_t'(tail_r - i_rd_point)) : '0;
  assign room_ok   = (used_head + ROOM_W'(a1_lines) <= ROOM_W'(ORD_DEPTH)) &&
                     (used_cpl + ROOM_W'(a1_lines) <= ROOM_W'(ORD_DEPTH)) &&
                     (used_rd + ROOM_W'(a1_lines) < ROOM_W'(ORD_DEPTH));

  assign fire = a1_valid_r && !i_table_full && i_ctx_ready && room_ok &&
                (a1_err == ERR_NONE || !err_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r        <= '0;
      hs_count_r    <= '0;
      alloc_count_r <= '0;
      alloc_valid_r <= 1'b0;
    end else begin
      hs_count_r    <= hs_count_r + COUNT_W'(aw_hs);
      alloc_count_r <= alloc_count_r + COUNT_W'(fire);
      if (fire) begin
        tail_r <= tail_r + seq_t'(a1_lines);
      end
      alloc_valid_r <= fire && !a1_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && !a1_fail) begin
      alloc_r.base     <= tail_r;
      alloc_r.lines    <= a1_lines;
      alloc_r.mode     <= a1_req_r.mode;
      alloc_r.ro       <= a1_req_r.user.ro;
      alloc_r.ido      <= a1_req_r.user.ido;
      alloc_r.class_id <= class_of(a1_req_r.user.req_id);
      alloc_r.snoop    <= a1_snoop;
    end
  end

  // burst table entry
  assign o_table_alloc = fire;
  assign o_table_id    = a1_req_r.id;
  assign o_table_base  = tail_r;
  assign o_table_lines = a1_lines;
  assign o_table_resp  = (a1_err == ERR_NONE) ? RESP_OKAY : error_resp(a1_err);

  // burst context for the w gatherer
  always_comb begin
    o_ctx            = '0;
    o_ctx.tag        = i_table_tag;
    o_ctx.failed     = a1_fail;
    o_ctx.base       = tail_r;
    o_ctx.lines      = a1_lines;
    o_ctx.page       = a1_req_r.addr[ADDR_W-1:PAGE_OFFSET_W];
    o_ctx.start      = a1_req_r.addr[PAGE_OFFSET_W-1:0];
    o_ctx.size       = a1_req_r.size;
    o_ctx.wrap_mask  = a1_shape_r.wrap_mask;
    o_ctx.revisit    = a1_shape_r.revisit;
    o_ctx.len        = a1_req_r.len;
    o_ctx.snoop      = a1_snoop;
    o_ctx.poison     = a1_req_r.user.poison;
    o_ctx.timeout    = a1_req_r.timeout;
    o_ctx.slice_base = a1_win.slice_base;
    o_ctx.id         = a1_req_r.id;
  end

  assign o_ctx_valid = fire;

  // error event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else if (fire && a1_err != ERR_NONE) begin
      err_valid_r <= 1'b1;
    end else if (i_err_ready) begin
      err_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && a1_err != ERR_NONE) begin
      err_r.code  <= a1_err;
      err_r.fatal <= (a1_err == ERR_WPOISON) && a1_req_r.poison_fatal;
      err_r.src   <= ESRC_PORT;
      err_r.unit  <= 2'(PORT);
      err_r.id    <= a1_req_r.id;
      err_r.addr  <= a1_req_r.addr;
    end
  end

  assign o_ord_alloc_valid = alloc_valid_r && i_rst_n;
  assign o_ord_alloc       = alloc_r;
  assign o_aw_hs           = aw_hs;
  assign o_hs_count        = hs_count_r;
  assign o_alloc_count     = alloc_count_r;
  assign o_tail            = tail_r;
  assign o_err_valid       = err_valid_r;
  assign o_err             = err_r;
  assign o_idle            = !skid_valid_r && !a1_valid_r;

  // a burst of the most lines must fit the ordering window, or it waits for room forever
  if (ORD_DEPTH <= BURST_LINES_MAX) begin : g_depth_check
    $error("the ordering window must hold a burst of the most lines");
  end

`ifndef SYNTHESIS
  a_skid_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |-> !skid_valid_r)
  else $error("aw accepted while the skid buffer is full");
  a_fire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> ROOM_W'(seq_t'(tail_r - i_head)) + ROOM_W'(a1_lines) <= ROOM_W'(ORD_DEPTH))
  else $error("ordering window overrun");
  a_alloc_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_valid_r |-> alloc_r.lines != '0 && int'(alloc_r.lines) <= BURST_LINES_MAX)
  else $error("ord_alloc with an out of range line count");
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    COUNT_W'(hs_count_r - alloc_count_r) <= COUNT_W'(2))
  else $error("more accepted writes pending than stages");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_valid_r && !i_err_ready |=> err_valid_r && $stable(
      err_r
  ))
  else $error("error event changed while waiting");
  a_ready_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n && i_drain) |-> !awready_r)
  else $error("aw ready while draining");
`endif

endmodule
