module bhm_xbar
  import bhm_pkg::*;
#(
    parameter  int PORTS       = NUM_PORTS,
    parameter  int SLICES      = NUM_SLICES,
    localparam int PORT_SEL_W  = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int SLICE_SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // port requests
    input  logic   [PORTS-1:0]                  i_wline_valid,
    input  logic   [PORTS-1:0][SLICE_SEL_W-1:0] i_wline_slice,
    input  wline_t [PORTS-1:0]                  i_wline,
    output logic   [PORTS-1:0][     SLICES-1:0] o_wline_credit,
    input  logic   [PORTS-1:0]                  i_rline_valid,
    input  logic   [PORTS-1:0][SLICE_SEL_W-1:0] i_rline_slice,
    input  rline_t [PORTS-1:0]                  i_rline,
    output logic   [PORTS-1:0][     SLICES-1:0] o_rline_credit,

    // per (slice, port) queue heads
    output logic   [SLICES-1:0][PORTS-1:0] o_wq_valid,
    output wline_t [SLICES-1:0][PORTS-1:0] o_wq,
    input  logic   [SLICES-1:0][PORTS-1:0] i_wq_pop,
    output logic   [SLICES-1:0][PORTS-1:0] o_rq_valid,
    output rline_t [SLICES-1:0][PORTS-1:0] o_rq,
    input  logic   [SLICES-1:0][PORTS-1:0] i_rq_pop,

    // write completions
    input  logic  [SLICES-1:0] i_slice_wcpl_valid,
    output logic  [SLICES-1:0] o_slice_wcpl_ready,
    input  wcpl_t [SLICES-1:0] i_slice_wcpl,
    output logic  [ PORTS-1:0] o_port_wcpl_valid,
    output wcpl_t [ PORTS-1:0] o_port_wcpl,

    // read ready notifications
    input  logic   [SLICES-1:0] i_slice_place_valid,
    output logic   [SLICES-1:0] o_slice_place_ready,
    input  place_t [SLICES-1:0] i_slice_place,
    output logic   [ PORTS-1:0] o_port_place_valid,
    output place_t [ PORTS-1:0] o_port_place,

    // pulls and pulled data
    input  logic   [ PORTS-1:0] i_port_pull_valid,
    output logic   [ PORTS-1:0] o_port_pull_ready,
    input  pull_t  [ PORTS-1:0] i_port_pull,
    output logic   [SLICES-1:0] o_slice_pull_valid,
    input  logic   [SLICES-1:0] i_slice_pull_ready,
    output pull_t  [SLICES-1:0] o_slice_pull,
    input  logic   [SLICES-1:0] i_slice_pdata_valid,
    output logic   [SLICES-1:0] o_slice_pdata_ready,
    input  pdata_t [SLICES-1:0] i_slice_pdata,
    output logic   [ PORTS-1:0] o_port_pdata_valid,
    output pdata_t [ PORTS-1:0] o_port_pdata,

    // ordering sideband
    input  logic       [SLICES-1:0]             i_slice_evt_valid,
    input  own_evt_t   [SLICES-1:0]             i_slice_evt,
    output logic       [ PORTS-1:0][SLICES-1:0] o_ord_evt_valid,
    output own_evt_t   [ PORTS-1:0][SLICES-1:0] o_ord_evt,
    input  logic       [SLICES-1:0]             i_slice_rel_valid,
    input  rel_req_t   [SLICES-1:0]             i_slice_rel,
    output logic       [ PORTS-1:0][SLICES-1:0] o_ord_rel_valid,
    output rel_req_t   [ PORTS-1:0][SLICES-1:0] o_ord_rel,
    input  logic       [ PORTS-1:0][SLICES-1:0] i_ord_rel_rsp_valid,
    input  rel_rsp_t   [ PORTS-1:0][SLICES-1:0] i_ord_rel_rsp,
    output logic       [SLICES-1:0][ PORTS-1:0] o_slice_rel_rsp_valid,
    output rel_rsp_t   [SLICES-1:0][ PORTS-1:0] o_slice_rel_rsp,
    input  logic       [ PORTS-1:0]             i_ord_commit_valid,
    input  commit_t    [ PORTS-1:0]             i_ord_commit,
    output logic       [SLICES-1:0][ PORTS-1:0] o_slice_commit_valid,
    output commit_t    [SLICES-1:0][ PORTS-1:0] o_slice_commit,
    input  ord_heads_t [ PORTS-1:0]             i_ord_heads,
    output seq_t       [SLICES-1:0][ PORTS-1:0] o_slice_heads
);

  localparam int RLINE_W = $bits(rline_t);
  localparam int WPAY_W = $bits(wline_pay_t);
  localparam int WHDR_W = $bits(wline_hdr_t);
  localparam int XQ_PTR_W = $clog2(XQ_DEPTH);
  localparam int XQ_CNT_W = $clog2(XQ_DEPTH + 1);

  // write payload register files, each shared by the queues of two slices of the port
  localparam int WRF_QUEUES = 2;
  localparam int WRF_PER_PORT = SLICES / WRF_QUEUES;
  localparam int WRF_QUEUE_W = $clog2(WRF_QUEUES);
  localparam int WRF_DEPTH = WRF_QUEUES * XQ_DEPTH;
  localparam int WRF_AW = $clog2(WRF_DEPTH);

  // four completions per (slice, port) queue, because a slice waits while any of its queues is full
  localparam int WCPL_SKID_DEPTH = 4;
  // placements, pulls and pulled data also queue per (source, destination) pair. a queue per
  // source alone would hold items behind one for a busy destination, which under uniform traffic
  // carries only about two thirds of an item per cycle to each destination
  localparam int VOQ_DEPTH = 4;
  localparam int PDATA_DEPTH = 2;

  // request queues
  logic     [SLICES-1:0][      PORTS-1:0]               wq_full;
  logic     [SLICES-1:0][      PORTS-1:0][XQ_CNT_W-1:0] wq_count;
  logic     [SLICES-1:0][      PORTS-1:0][  WHDR_W-1:0] wq_header;
  logic     [ PORTS-1:0][     SLICES-1:0]               wq_shown;
  logic     [ PORTS-1:0][     SLICES-1:0][  WPAY_W-1:0] wq_payload;
  logic     [SLICES-1:0][      PORTS-1:0]               rq_empty;
  logic     [SLICES-1:0][      PORTS-1:0]               rq_full;
  logic     [ PORTS-1:0][     SLICES-1:0]               wline_credit_r;
  logic     [ PORTS-1:0][     SLICES-1:0]               rline_credit_r;

  // sideband registers
  logic     [ PORTS-1:0][     SLICES-1:0]               ord_evt_valid_r;
  own_evt_t [SLICES-1:0]                                evt_r;
  logic     [ PORTS-1:0][     SLICES-1:0]               ord_rel_valid_r;
  rel_req_t [SLICES-1:0]                                rel_r;
  logic     [SLICES-1:0][      PORTS-1:0]               slice_rel_rsp_valid_r;
  rel_rsp_t [ PORTS-1:0][     SLICES-1:0]               rel_rsp_r;
  logic     [SLICES-1:0][      PORTS-1:0]               slice_commit_valid_r;
  commit_t  [ PORTS-1:0]                                commit_r;
  seq_t     [ PORTS-1:0]                                heads_r;

  // response routing
  logic     [SLICES-1:0][     PORT_W-1:0]               wcpl_dest;
  logic     [ PORTS-1:0][     SLICES-1:0]               wcpl_room_nxt;
  logic     [SLICES-1:0]                                wcpl_ready_r;
  logic     [SLICES-1:0][ PORT_SEL_W-1:0]               place_dest;
  logic     [SLICES-1:0][ PORT_SEL_W-1:0]               pdata_dest;
  logic     [ PORTS-1:0][SLICE_SEL_W-1:0]               pull_dest;

  // per (slice, port) request queues
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      logic       wq_push;
      logic       rq_push;
      wline_hdr_t header_in;

      assign header_in = wline_hdr_t'(i_wline[p] >> WPAY_W);
      assign wq_push   = i_wline_valid[p] && (i_wline_slice[p] == SLICE_SEL_W'(s));
      assign rq_push   = i_rline_valid[p] && (i_rline_slice[p] == SLICE_SEL_W'(s));

      // write line headers, the payloads are held per port below. the queue is shown by its head
      // register, not by the header count
      /* verilator lint_off PINCONNECTEMPTY */
      bhm_fifo #(
          .WIDTH(WHDR_W),
          .DEPTH(XQ_DEPTH)
      ) u_wq (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (wq_push),
          .i_data (header_in),
          .o_full (wq_full[s][p]),
          .i_pop  (i_wq_pop[s][p]),
          .o_data (wq_header[s][p]),
          .o_empty(),
          .o_count(wq_count[s][p])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign o_wq[s][p] = {wq_header[s][p], wq_payload[p][s]};

      // the read queue count is not needed, the port keeps its own credits
      /* verilator lint_off PINCONNECTEMPTY */
      bhm_fifo #(
          .WIDTH(RLINE_W),
          .DEPTH(XQ_DEPTH)
      ) u_rq (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (rq_push),
          .i_data (i_rline[p]),
          .o_full (rq_full[s][p]),
          .i_pop  (i_rq_pop[s][p]),
          .o_data (o_rq[s][p]),
          .o_empty(rq_empty[s][p]),
          .o_count()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign o_wq_valid[s][p] = wq_shown[p][s];
      // the tracker reads this valid late in its cycle, so it comes straight from the queue's
      // empty register
      assign o_rq_valid[s][p] = !rq_empty[s][p];
    end
  end

  // the port and slice fields of the package types set the largest size
  if (PORTS < 1 || PORTS > NUM_PORTS || SLICES < 2 || SLICES > NUM_SLICES) begin : g_size
    $error("crossbar size out of range");
  end

  if (WHDR_W + WPAY_W != $bits(wline_t)) begin : g_wline_size
    $error("write line header and payload do not make up the write line");
  end

  // the register file rows of a queue are addressed by a wrapping pointer
  if (2 ** XQ_PTR_W != XQ_DEPTH || WRF_QUEUES * WRF_PER_PORT != SLICES) begin : g_wrf_size
    $error("queue depth must be a power of two and the slices must pair up on the register files");
  end

  // write line payloads. the first two payloads of every queue are held in its head and next
  // registers, the rest wait in a register file shared by WRF_QUEUES queues of the port. a read
  // is issued only while the queue keeps at most one register full after this cycle, so the
  // payload read lands in head or next in the cycle after, whether or not the queue is popped then
  for (genvar p = 0; p < PORTS; p++) begin : g_wpay
    logic [WPAY_W-1:0] pay_in;

    assign pay_in = WPAY_W'(i_wline[p]);

    for (genvar f = 0; f < WRF_PER_PORT; f++) begin : g_rf
      logic [     WPAY_W-1:0]               rd_data;
      logic                                 wr_en;
      logic [     WRF_AW-1:0]               wr_addr;
      logic                                 rd_en;
      logic [     WRF_AW-1:0]               rd_addr;
      logic [ WRF_QUEUES-1:0]               arrive;
      logic [ WRF_QUEUES-1:0]               pop;
      logic [ WRF_QUEUES-1:0][         1:0] kept;
      logic [ WRF_QUEUES-1:0][         1:0] loaded;
      logic [ WRF_QUEUES-1:0]               room;
      logic [ WRF_QUEUES-1:0]               direct;
      logic [ WRF_QUEUES-1:0]               spill;
      logic [ WRF_QUEUES-1:0]               fill_req;
      logic [ WRF_QUEUES-1:0]               fill_urgent;
      logic [ WRF_QUEUES-1:0]               fill_pick;
      logic [ WRF_QUEUES-1:0]               fill_grant;
      logic [WRF_QUEUE_W-1:0]               fill_idx;
      logic                                 fill_any;
      logic [ WRF_QUEUES-1:0]               fill_r;
      logic [ WRF_QUEUES-1:0]               head_valid_r;
      logic [ WRF_QUEUES-1:0]               next_valid_r;
      logic [ WRF_QUEUES-1:0][  WPAY_W-1:0] head_r;
      logic [ WRF_QUEUES-1:0][  WPAY_W-1:0] next_r;
      logic [ WRF_QUEUES-1:0][XQ_CNT_W-1:0] held_r;
      logic [ WRF_QUEUES-1:0][XQ_PTR_W-1:0] wr_ptr_r;
      logic [ WRF_QUEUES-1:0][XQ_PTR_W-1:0] rd_ptr_r;
      logic [WRF_QUEUE_W-1:0]               wr_queue;

      for (genvar q = 0; q < WRF_QUEUES; q++) begin : g_queue
        localparam int S = f * WRF_QUEUES + q;

        // kept counts the registers still full after a pop. a payload read in the last cycle
        // lands behind them, and an arriving payload lands behind that while no payload of the
        // queue waits in the register file
        assign arrive[q] = i_wline_valid[p] && (i_wline_slice[p] == SLICE_SEL_W'(S));
        assign pop[q] = i_wq_pop[S][p];
        assign kept[q] = 2'(head_valid_r[q]) + 2'(next_valid_r[q]) - 2'(pop[q]);
        assign direct[q] = arrive[q] && (held_r[q] == '0) && room[q];
        assign spill[q] = arrive[q] && !direct[q];

        // room means at most one register full after the pop and the landing read. the pop
        // comes late from the slice and reaches the register file read address, so it is
        // applied last. a popped queue always has room, because at most two payloads are held
        // or landing
        assign loaded[q] = 2'(head_valid_r[q]) + 2'(next_valid_r[q]) + 2'(fill_r[q]);
        assign room[q] = pop[q] || (loaded[q] <= 2'd1);

        // a read waits for room in head or next, and one whose queue is left with no register
        // full goes first
        assign fill_req[q] = (held_r[q] != '0) && room[q];
        assign fill_urgent[q] = (held_r[q] != '0) &&
                                ((loaded[q] == 2'd0) || (pop[q] && loaded[q] == 2'd1));

        assign wq_shown[p][S] = head_valid_r[q];
        assign wq_payload[p][S] = head_r[q];

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            head_valid_r[q] <= 1'b0;
            next_valid_r[q] <= 1'b0;
            fill_r[q]       <= 1'b0;
            held_r[q]       <= '0;
            wr_ptr_r[q]     <= '0;
            rd_ptr_r[q]     <= '0;
          end else begin
            head_valid_r[q] <= (kept[q] + 2'(fill_r[q]) + 2'(direct[q])) != 2'd0;
            next_valid_r[q] <= (kept[q] + 2'(fill_r[q]) + 2'(direct[q])) == 2'd2;
            fill_r[q] <= fill_grant[q];
            held_r[q] <= held_r[q] + XQ_CNT_W'(spill[q]) - XQ_CNT_W'(fill_grant[q]);
            if (spill[q]) begin
              wr_ptr_r[q] <= wr_ptr_r[q] + 1'b1;
            end
            if (fill_grant[q]) begin
              rd_ptr_r[q] <= rd_ptr_r[q] + 1'b1;
            end
          end
        end

        // head and next loads, in queue order: the kept registers, the payload read, the arrival
        always_ff @(posedge i_clk) begin
          if (pop[q] && next_valid_r[q]) begin
            head_r[q] <= next_r[q];
          end else if (kept[q] == 2'd0 && fill_r[q]) begin
            head_r[q] <= rd_data;
          end else if (kept[q] == 2'd0 && direct[q]) begin
            head_r[q] <= pay_in;
          end
        end

        always_ff @(posedge i_clk) begin
          if (kept[q] == 2'd1 && fill_r[q]) begin
            next_r[q] <= rd_data;
          end else if (kept[q] + 2'(fill_r[q]) == 2'd1 && direct[q]) begin
            next_r[q] <= pay_in;
          end
        end
      end

      // one payload read per register file and cycle
      assign fill_pick = (fill_urgent != '0) ? fill_urgent : fill_req;

      bhm_rr_arb #(
          .N(WRF_QUEUES)
      ) u_fill_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (fill_pick),
          .i_advance  (1'b1),
          .o_grant    (fill_grant),
          .o_grant_idx(fill_idx),
          .o_valid    (fill_any)
      );

      // the port sends at most one line per cycle
      always_comb begin
        wr_queue = '0;
        for (int q = 0; q < WRF_QUEUES; q++) begin
          wr_queue |= spill[q] ? WRF_QUEUE_W'(q) : '0;
        end
      end

      assign wr_en   = spill != '0;
      assign wr_addr = {wr_queue, wr_ptr_r[wr_queue]};
      assign rd_en   = fill_any;
      assign rd_addr = {fill_idx, rd_ptr_r[fill_idx]};

      // each queue has XQ_DEPTH rows, because a queue waiting for reads can hold all its
      // payloads in the register file
      bhm_ram_1r1w #(
          .DEPTH(WRF_DEPTH),
          .WIDTH(WPAY_W)
      ) u_pay (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en),
          .i_wr_addr(wr_addr),
          .i_wr_data(pay_in),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_addr),
          .o_rd_data(rd_data)
      );

`ifndef SYNTHESIS
      for (genvar q = 0; q < WRF_QUEUES; q++) begin : g_queue_check
        localparam int S = f * WRF_QUEUES + q;

        a_fill_lands :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[q] |-> kept[q] <= 2'd1)
        else $error("payload read with no head or next register to land in");
        a_loaded_range :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) loaded[q] <= 2'd2)
        else $error("more than two payloads held or landing");
        a_room :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          room[q] == (kept[q] + 2'(fill_r[q]) <= 2'd1))
        else $error("late pop decode differs from the kept count");
        a_next_behind_head :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          next_valid_r[q] |-> head_valid_r[q])
        else $error("next register full with an empty head");
        a_payload_count :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          int'(wq_count[S][p]) == int'(head_valid_r[q]) + int'(next_valid_r[q]) + int'(fill_r[q]) +
            int'(held_r[q]))
        else $error("write payloads and headers out of step");
      end

      a_one_spill :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(spill))
      else $error("two payloads written to one register file in a cycle");
`endif
    end
  end

  // credit return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wline_credit_r <= '0;
      rline_credit_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLICES; s++) begin
          wline_credit_r[p][s] <= i_wq_pop[s][p];
          rline_credit_r[p][s] <= i_rq_pop[s][p];
        end
      end
    end
  end

  assign o_wline_credit = wline_credit_r;
  assign o_rline_credit = rline_credit_r;

  // destinations of the slice items
  for (genvar s = 0; s < SLICES; s++) begin : g_slice_dest
    assign wcpl_dest[s]  = i_slice_wcpl[s].port;
    assign place_dest[s] = PORT_SEL_W'(i_slice_place[s].port);
    assign pdata_dest[s] = PORT_SEL_W'(i_slice_pdata[s].port);
  end

  // write completions to the ports, through a queue per (slice, port) pair. a shared queue per
  // slice would stall behind a completion for a busy port, and every slice carries close to one
  // completion per cycle under a full write stream
  for (genvar p = 0; p < PORTS; p++) begin : g_wcpl
    logic [SLICES-1:0] valid;

    for (genvar s = 0; s < SLICES; s++) begin : g_src
      assign valid[s] = i_slice_wcpl_valid[s] && o_slice_wcpl_ready[s] &&
                        (wcpl_dest[s] == PORT_W'(p));
    end

    // the per-queue ready is replaced by the slice-wide one below
    /* verilator lint_off PINCONNECTEMPTY */
    bhm_xbar_route #(
        .N_IN      (SLICES),
        .N_OUT     (1),
        .WIDTH     ($bits(wcpl_t)),
        .SKID_DEPTH(WCPL_SKID_DEPTH)
    ) u_wcpl (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (valid),
        .o_ready   (),
        .o_room_nxt(wcpl_room_nxt[p]),
        .i_dest    ('0),
        .i_data    (i_slice_wcpl),
        .o_valid   (o_port_wcpl_valid[p]),
        .i_ready   (1'b1),
        .o_data    (o_port_wcpl[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // a slice may send a completion only while every one of its port queues has room. the ready
  // then leaves a register and does not depend on the port of the completion on offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wcpl_ready_r <= '0;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        wcpl_ready_r[s] <= 1'b1;
        for (int p = 0; p < PORTS; p++) begin
          if (!wcpl_room_nxt[p][s]) wcpl_ready_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_slice_wcpl_ready = wcpl_ready_r;

  // read placement reports to the ports
  bhm_xbar_voq #(
      .N_IN (SLICES),
      .N_OUT(PORTS),
      .WIDTH($bits(place_t)),
      .DEPTH(VOQ_DEPTH)
  ) u_place (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_slice_place_valid),
      .o_ready(o_slice_place_ready),
      .i_dest (place_dest),
      .i_data (i_slice_place),
      .o_valid(o_port_place_valid),
      .i_ready('1),
      .o_data (o_port_place)
  );

  // pulled data to the ports
  bhm_xbar_voq #(
      .N_IN (SLICES),
      .N_OUT(PORTS),
      .WIDTH($bits(pdata_t)),
      .DEPTH(PDATA_DEPTH)
  ) u_pdata (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_slice_pdata_valid),
      .o_ready(o_slice_pdata_ready),
      .i_dest (pdata_dest),
      .i_data (i_slice_pdata),
      .o_valid(o_port_pdata_valid),
      .i_ready('1),
      .o_data (o_port_pdata)
  );

  // pulls to the slices
  for (genvar p = 0; p < PORTS; p++) begin : g_pull_dest
    assign pull_dest[p] = SLICE_SEL_W'(i_port_pull[p].slice);
  end

  bhm_xbar_voq #(
      .N_IN (PORTS),
      .N_OUT(SLICES),
      .WIDTH($bits(pull_t)),
      .DEPTH(VOQ_DEPTH)
  ) u_pull (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_port_pull_valid),
      .o_ready(o_port_pull_ready),
      .i_dest (pull_dest),
      .i_data (i_port_pull),
      .o_valid(o_slice_pull_valid),
      .i_ready(i_slice_pull_ready),
      .o_data (o_slice_pull)
  );

  // ordering sideband, one register stage in each direction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_evt_valid_r       <= '0;
      ord_rel_valid_r       <= '0;
      slice_rel_rsp_valid_r <= '0;
      slice_commit_valid_r  <= '0;
      heads_r               <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLICES; s++) begin
          ord_evt_valid_r[p][s] <= i_slice_evt_valid[s] && (i_slice_evt[s].port == PORT_W'(p));
          ord_rel_valid_r[p][s] <= i_slice_rel_valid[s] && (i_slice_rel[s].port == PORT_W'(p));
          slice_rel_rsp_valid_r[s][p] <= i_ord_rel_rsp_valid[p][s];
          slice_commit_valid_r[s][p] <= i_ord_commit_valid[p] &&
                                        (i_ord_commit[p].slice == SLICE_W'(s));
        end
        heads_r[p] <= i_ord_heads[p].head;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    evt_r     <= i_slice_evt;
    rel_r     <= i_slice_rel;
    rel_rsp_r <= i_ord_rel_rsp;
    commit_r  <= i_ord_commit;
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int s = 0; s < SLICES; s++) begin
        o_ord_evt[p][s]       = evt_r[s];
        o_ord_rel[p][s]       = rel_r[s];
        o_slice_rel_rsp[s][p] = rel_rsp_r[p][s];
        o_slice_commit[s][p]  = commit_r[p];
        o_slice_heads[s][p]   = heads_r[p];
      end
    end
  end

  assign o_ord_evt_valid       = ord_evt_valid_r;
  assign o_ord_rel_valid       = ord_rel_valid_r;
  assign o_slice_rel_rsp_valid = slice_rel_rsp_valid_r;
  assign o_slice_commit_valid  = slice_commit_valid_r;

`ifndef SYNTHESIS
  for (genvar s = 0; s < SLICES; s++) begin : g_slice_check
    for (genvar p = 0; p < PORTS; p++) begin : g_port_check
      a_wq_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wline_valid[p] && i_wline_slice[p] == SLICE_SEL_W'(s) |-> !wq_full[s][p])
      else $error("write line sent without a credit");
      a_rq_credit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rline_valid[p] && i_rline_slice[p] == SLICE_SEL_W'(s) |-> !rq_full[s][p])
      else $error("read line sent without a credit");
      a_wq_pop :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wq_pop[s][p] |-> o_wq_valid[s][p])
      else $error("write queue popped while empty");
      a_rq_pop :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rq_pop[s][p] |-> o_rq_valid[s][p])
      else $error("read queue popped while empty");
      a_commit_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ord_commit_valid[p] && i_ord_commit[p].slice == SLICE_W'(s) |=> o_slice_commit_valid[s][p])
      else $error("commit not delivered after one cycle");
      a_rel_rsp_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ord_rel_rsp_valid[p][s] |=> o_slice_rel_rsp_valid[s][p])
      else $error("release answer not delivered after one cycle");
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_check
    a_wline_hash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wline_valid[p] |-> i_wline_slice[p] == SLICE_SEL_W'(slice_of(
        i_wline[p].addr
    )))
    else $error("write line sent to the wrong slice");
    a_rline_hash :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rline_valid[p] |-> i_rline_slice[p] == SLICE_SEL_W'(slice_of(
        i_rline[p].addr
    )))
    else $error("read line sent to the wrong slice");
    a_pull_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_pull_valid[p] |-> int'(i_port_pull[p].slice) < SLICES)
    else $error("pull to a slice out of range");
    a_commit_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ord_commit_valid[p] |-> int'(i_ord_commit[p].slice) < SLICES)
    else $error("commit to a slice out of range");
  end

  // the routes take the low bits of a port field, so a port beyond the size would be misrouted
  for (genvar s = 0; s < SLICES; s++) begin : g_dest_check
    a_wcpl_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_wcpl_valid[s] |-> int'(i_slice_wcpl[s].port) < PORTS)
    else $error("completion to a port out of range");
    a_place_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_place_valid[s] |-> int'(i_slice_place[s].port) < PORTS)
    else $error("placement to a port out of range");
    a_pdata_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_pdata_valid[s] |-> int'(i_slice_pdata[s].port) < PORTS)
    else $error("pulled data to a port out of range");
    a_evt_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_evt_valid[s] |-> int'(i_slice_evt[s].port) < PORTS)
    else $error("event to a port out of range");
    a_rel_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_rel_valid[s] |-> int'(i_slice_rel[s].port) < PORTS)
    else $error("release request to a port out of range");
  end
`endif

endmodule
