module bhm_snp_out
  import bhm_pkg::*;
  import bhm_snp_pkg::*;
#(
    parameter  int SLICE      = 0,
    parameter  int ENTRIES    = NUM_TRK,
    parameter  int RES_DEPTH  = 256,
    parameter  int RES_PUSHES = 4,
    localparam int IDX_W      = $clog2(ENTRIES),
    localparam int RES_CNT_W  = $clog2(RES_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // decoded results, lanes in the order they must reach the tracker
    input  logic [RES_PUSHES-1:0]            i_push,
    input  res_t [RES_PUSHES-1:0]            i_res,
    output logic [ RES_CNT_W-1:0]            o_res_count,
    output logic [           2:0]            o_res_inflight,
    output logic [   ENTRIES-1:0]            o_pend_late,

    // line and data tables
    input logic       i_addr_wr,
    input logic       [IDX_W-1:0] i_addr_trk,
    input line_addr_t i_addr,
    input logic       i_data_wr,
    input logic       [IDX_W-1:0] i_data_trk,
    input line_data_t i_data,
    input line_mask_t i_poison,

    // tracker
    output logic     o_rsp_valid,
    output snp_rsp_t o_rsp,

    // error records
    input  logic           [1:0] i_stray_new,
    input  logic                 i_illegal_new,
    output logic                 o_err_valid,
    input  logic                 i_err_ready,
    output err_evt_t             o_err,
    output logic                 o_quiet
);

  localparam int ERR_DEPTH = 4;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);
  localparam int PEND_W = 16;

  localparam int DATA_RAM_W = STRB_W + DATA_W;

  // result queue and output
  logic       [RES_PUSHES-1:0]            res_push_r;
  res_t       [RES_PUSHES-1:0]            res_in_r;
  logic                                   res_pop;
  res_t                                   res_head;
  logic                                   res_empty;
  logic       [ RES_CNT_W-1:0]            res_count;
  logic                                   head_data;
  logic                                   head_fast;
  logic                                   p1_valid_r;
  logic                                   res_direct;
  res_t                                   p1_r;
  logic                                   p1_data_r;
  logic       [DATA_RAM_W-1:0]            data_q;
  line_addr_t                             addr_q;
  logic                                   rsp_valid_r;
  snp_rsp_t                               rsp_r;
  logic       [   ENTRIES-1:0]            pend_late_r;
  logic                                   c_late;
  logic                                   d_late;
  logic                                   out_late;

  // error events
  logic                                   err_push;
  err_evt_t                               err_in;
  logic                                   err_pop;
  logic                                   err_full;
  logic                                   err_empty;
  logic       [ ERR_CNT_W-1:0]            err_count;
  logic                                   err_room;
  logic       [    PEND_W-1:0]            stray_pend_r;
  logic       [    PEND_W-1:0]            illegal_pend_r;
  logic                                   drain_stray;
  logic                                   err_for_head;
  logic                                   drain_illegal;
  logic       [           1:0]            stray_new_r;
  logic                                   illegal_new_r;

  // snoop line of each tracker, read for error records. the table enables are gated by reset
  // because their registers are undefined until the first reset edge
  bhm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(LINE_ADDR_W)
  ) u_addr_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_addr_wr && i_rst_n),
      .i_wr_addr(i_addr_trk),
      .i_wr_data(i_addr),
      .i_rd_en  (res_pop && res_head.err && i_rst_n),
      .i_rd_addr(IDX_W'(res_head.trk)),
      .o_rd_data(addr_q)
  );

  // snoop data by tracker, written when a beat is taken and read when its result leaves
  bhm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DATA_RAM_W)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_data_wr && i_rst_n),
      .i_wr_addr(i_data_trk),
      .i_wr_data({i_poison, i_data}),
      .i_rd_en  (res_pop && head_data && i_rst_n),
      .i_rd_addr(IDX_W'(res_head.trk)),
      .o_rd_data(data_q)
  );

  // result queue

  assign o_res_inflight = 3'(res_push_r[0]) + 3'(res_push_r[1]) + 3'(res_push_r[2])
                          + 3'(res_push_r[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_push_r <= '0;
    else res_push_r <= i_push;
  end

  always_ff @(posedge i_clk) begin
    res_in_r <= i_res;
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

  assign o_res_count = res_count;

  // a result with an error record leaves the queue only when the event fifo has room for it
  assign err_room  = (err_count <= ERR_CNT_W'(ERR_DEPTH - 2));
  assign head_data = (res_head.kind == SRES_MODIFIED) || (res_head.kind == SRES_LATE_MOD);
  assign head_fast = !head_data && !res_head.err && !p1_valid_r;
  assign res_pop   = !res_empty && (!res_head.err || err_room);

  // a result without data or error record skips the ram read stage when that stage is empty,
  // so results still leave in queue order
  assign res_direct = res_pop && head_fast;

  // LATE_MOD results are marked per tracker from their push until they leave the ram read stage,
  // so that a quarantine end passing one can announce it
  assign c_late   = i_push[0] && (i_res[0].kind == SRES_LATE_MOD);
  assign d_late   = i_push[1] && (i_res[1].kind == SRES_LATE_MOD);
  assign out_late = p1_valid_r && (p1_r.kind == SRES_LATE_MOD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_late_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if ((c_late && (32'(i_res[0].trk) == i)) || (d_late && (32'(i_res[1].trk) == i)) ||
            (i_push[3] && (32'(i_res[3].trk) == i)))
          pend_late_r[i] <= 1'b1;
        else if (out_late && (32'(p1_r.trk) == i)) pend_late_r[i] <= 1'b0;
      end
    end
  end

  assign o_pend_late = pend_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      p1_valid_r  <= res_pop && !res_direct;
      rsp_valid_r <= p1_valid_r || res_direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_pop) begin
      p1_r      <= res_head;
      p1_data_r <= head_data;
    end
  end

  // the output register is loaded every cycle under registered selects, so the queue head
  // reaches it through no pop decision. it is read only while its valid is set
  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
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
  assign o_rsp       = rsp_r;

  // error events

  // records of the result queue go first, so strays drain only while its head has none
  assign err_for_head = !res_empty && res_head.err;
  assign drain_illegal = !(p1_valid_r && p1_r.err) && !err_for_head && !err_full
                         && (illegal_pend_r != '0);
  assign drain_stray   = !(p1_valid_r && p1_r.err) && !err_for_head && !err_full
                         && (illegal_pend_r == '0) && (stray_pend_r != '0);
  assign err_push = (p1_valid_r && p1_r.err) || drain_illegal || drain_stray;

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
      stray_new_r    <= i_stray_new;
      illegal_new_r  <= i_illegal_new;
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

  assign o_quiet = res_empty && (res_push_r == '0) && !p1_valid_r && !rsp_valid_r
                   && err_empty && (stray_pend_r == '0) && (illegal_pend_r == '0)
                   && (stray_new_r == '0) && !illegal_new_r;

`ifndef SYNTHESIS
  // trackers whose snoop data waits in the ram for its result to leave the queue
  logic [ENTRIES-1:0] data_held_r;
  logic [ENTRIES-1:0] data_push;

  always_comb begin
    data_push = '0;
    for (int k = 0; k < RES_PUSHES; k++) begin
      if (i_push[k] && (i_res[k].kind == SRES_MODIFIED || i_res[k].kind == SRES_LATE_MOD))
        data_push[IDX_W'(i_res[k].trk)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_held_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (data_push[i]) data_held_r[i] <= 1'b1;
        else if (res_pop && head_data && (32'(res_head.trk) == i)) data_held_r[i] <= 1'b0;
      end
    end
  end

  a_data_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_wr |-> !data_held_r[i_data_trk])
  else $error("snoop data written over a line whose result has not left");
  a_data_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (data_push & data_held_r) == '0)
  else $error("second data result for a tracker whose first has not left");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("error event dropped or changed before its handshake");
  a_err_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full)
  else $error("error event pushed into a full fifo");
  a_pend_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stray_pend_r != '1) && (illegal_pend_r != '1))
  else $error("pending stray count saturated");
`endif

endmodule
