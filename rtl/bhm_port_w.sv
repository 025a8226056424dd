module bhm_port_w
  import bhm_pkg::*;
  import bhm_port_pkg::*;
#(
    parameter int PORT = 0,
    parameter int CTX_DEPTH = 4,
    parameter int LINE_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi write data
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [STRB_W-1:0] i_wstrb,
    input  logic              i_wlast,

    // burst contexts
    input  logic  i_ctx_valid,
    input  wctx_t i_ctx,
    output logic  o_ctx_ready,

    // ordering unit
    output logic      o_ord_bval_valid,
    output ord_bval_t o_ord_bval,

    // lines to the crossbar
    output logic                    o_wline_valid,
    output logic   [   SLICE_W-1:0] o_wline_slice,
    output wline_t                  o_wline,
    input  logic   [NUM_SLICES-1:0] i_wline_credit,

    // write burst table
    output logic                       o_wdone_valid,
    output burst_tag_t                 o_wdone_tag,
    output logic                       o_sent_valid,
    output logic       [ORD_IDX_W-1:0] o_sent_seq,
    output burst_tag_t                 o_sent_tag,

    // error event
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,

    output logic o_idle
);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  localparam int BEAT_DEPTH = 2;
  localparam int BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int CTX_CNT_W = $clog2(CTX_DEPTH + 1);
  localparam int LINE_CNT_W = $clog2(LINE_DEPTH + 1);
  localparam int CREDIT_W = $clog2(XQ_DEPTH + 1);

  // beat buffer
  logic                                        wready_r;
  logic                                        w_hs;
  wbeat_t                                      beat_in;
  wbeat_t                                      beat;
  logic                                        beat_full;
  logic                                        beat_empty;
  logic         [BEAT_CNT_W-1:0]               beat_count;
  logic         [BEAT_CNT_W-1:0]               beat_count_nxt;

  // context queue
  wctx_t                                       ctx_head;
  logic                                        ctx_full;
  logic                                        ctx_empty;
  logic         [ CTX_CNT_W-1:0]               ctx_count;
  logic                                        ctx_pop;

  // gatherer
  logic                                        g_valid_r;
  wctx_t                                       g_ctx_r;
  page_off_t                                   g_off_r;
  logic         [ AXI_LEN_W-1:0]               g_beat_r;
  line_count_t                                 g_sent_r;
  logic                                        g_open_r;
  logic                                        g_stashed_r;
  logic                                        g_bad_last_r;
  logic         [    DATA_W-1:0]               acc_data_r;
  line_mask_t                                  acc_strb_r;
  logic         [    DATA_W-1:0]               hold_data_r;
  line_mask_t                                  hold_strb_r;

  logic                                        go;
  logic                                        last;
  page_line_t                                  line;
  page_line_t                                  start_line;
  page_off_t                                   off_next;
  line_mask_t                                  lanes;
  line_mask_t                                  strb_eff;
  logic                                        use_hold;
  logic         [    DATA_W-1:0]               src_data;
  line_mask_t                                  src_strb;
  logic         [    DATA_W-1:0]               merged_data;
  line_mask_t                                  merged_strb;
  logic                                        line_done;
  logic                                        stash;
  logic                                        push;
  logic                                        finish;
  logic                                        wlast_ok;
  wline_entry_t                                entry;

  // line queue and send
  wline_entry_t                                line_head;
  logic                                        line_full;
  logic                                        line_empty;
  logic         [LINE_CNT_W-1:0]               line_count;
  logic                                        send;
  logic         [NUM_SLICES-1:0][CREDIT_W-1:0] credit_r;
  logic                                        wline_valid_r;
  logic         [   SLICE_W-1:0]               wline_slice_r;
  wline_t                                      wline_r;

  // outputs
  logic                                        bval_valid_r;
  ord_bval_t                                   bval_r;
  logic                                        err_valid_r;
  err_evt_t                                    err_r;

  // beat buffer with a registered ready
  assign w_hs           = i_wvalid && o_wready;
  assign beat_in.data   = i_wdata;
  assign beat_in.strb   = i_wstrb;
  assign beat_in.last   = i_wlast;
  assign beat_count_nxt = beat_count + BEAT_CNT_W'(w_hs) - BEAT_CNT_W'(go);

  bhm_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_hs),
      .i_data (beat_in),
      .o_full (beat_full),
      .i_pop  (go),
      .o_data (beat),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wready_r <= 1'b1;
    end else begin
      wready_r <= beat_count_nxt < BEAT_CNT_W'(BEAT_DEPTH);
    end
  end

  // no transfer is accepted in reset, and one can be in the first cycle after it
  assign o_wready = wready_r && i_rst_n;

  // burst contexts in aw order
  bhm_fifo #(
      .WIDTH($bits(wctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_ctx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ctx_valid),
      .i_data (i_ctx),
      .o_full (ctx_full),
      .i_pop  (ctx_pop),
      .o_data (ctx_head),
      .o_empty(ctx_empty),
      .o_count(ctx_count)
  );

  assign o_ctx_ready = !ctx_full;
  assign ctx_pop = !ctx_empty && (!g_valid_r || finish);

  // beat in the current burst
  assign last = g_beat_r == g_ctx_r.len;
  assign line = g_off_r[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  assign off_next = next_offset(g_off_r, g_ctx_r.size, g_ctx_r.wrap_mask);
  assign lanes = lane_mask(g_off_r[LINE_OFFSET_W-1:0], g_ctx_r.size);
  assign strb_eff = beat.strb & lanes;
  assign line_done = last || (off_next[PAGE_OFFSET_W-1:LINE_OFFSET_W] != line);
  assign wlast_ok = beat.last && !g_bad_last_r;

  // a wrap that starts inside a line parks that line until its last beats come back to it
  assign start_line = g_ctx_r.start[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  assign use_hold = !g_open_r && g_stashed_r && (line == start_line);
  assign stash = line_done && !last && g_ctx_r.revisit && !g_stashed_r;
  assign push = go && line_done && !stash && !g_ctx_r.failed;
  assign finish = go && last;

  assign go = g_valid_r && !beat_empty && (g_ctx_r.failed || !line_full) &&
              (!last || g_ctx_r.failed || !err_valid_r);

  always_comb begin
    src_data = use_hold ? hold_data_r : acc_data_r;
    src_strb = g_open_r ? acc_strb_r : (use_hold ? hold_strb_r : '0);
    for (int b = 0; b < STRB_W; b++) begin
      merged_data[b*8+:8] = strb_eff[b] ? beat.data[b*8+:8] : src_data[b*8+:8];
    end
    merged_strb = src_strb | strb_eff;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_valid_r <= 1'b0;
    end else if (!g_valid_r || finish) begin
      g_valid_r <= !ctx_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_pop) begin
      g_ctx_r      <= ctx_head;
      g_off_r      <= ctx_head.start;
      g_beat_r     <= '0;
      g_sent_r     <= '0;
      g_open_r     <= 1'b0;
      g_stashed_r  <= 1'b0;
      g_bad_last_r <= 1'b0;
    end else if (go) begin
      g_off_r      <= off_next;
      g_beat_r     <= g_beat_r + 1'b1;
      g_sent_r     <= g_sent_r + line_count_t'(push);
      g_open_r     <= !line_done;
      g_stashed_r  <= g_stashed_r || stash;
      g_bad_last_r <= g_bad_last_r || beat.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go && !line_done) begin
      acc_data_r <= merged_data;
      acc_strb_r <= merged_strb;
    end
    if (go && stash) begin
      hold_data_r <= merged_data;
      hold_strb_r <= merged_strb;
    end
  end

  // gathered line
  always_comb begin
    entry              = '0;
    entry.tag          = g_ctx_r.tag;
    entry.slice        = g_ctx_r.slice_base ^ line_fold(line);
    entry.line.port    = PORT_W'(PORT);
    entry.line.addr    = {g_ctx_r.page, line};
    entry.line.seq     = g_ctx_r.base + seq_t'(g_sent_r);
    entry.line.snoop   = g_ctx_r.snoop;
    entry.line.poison  = g_ctx_r.poison;
    entry.line.timeout = g_ctx_r.timeout;
    entry.line.strb    = merged_strb;
    entry.line.data    = merged_data;
  end

  bhm_fifo #(
      .WIDTH($bits(wline_entry_t)),
      .DEPTH(LINE_DEPTH)
  ) u_lines (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (entry),
      .o_full (line_full),
      .i_pop  (send),
      .o_data (line_head),
      .o_empty(line_empty),
      .o_count(line_count)
  );

  // send under credits
  assign send = !line_empty && (credit_r[line_head.slice] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_r[s] <= CREDIT_W'(XQ_DEPTH);
      end
      wline_valid_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_r[s] <= credit_r[s] + CREDIT_W'(i_wline_credit[s]) -
                       CREDIT_W'(send && line_head.slice == SLICE_W'(s));
      end
      wline_valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      wline_slice_r <= line_head.slice;
      wline_r       <= line_head.line;
    end
  end

  // burst validation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bval_valid_r <= 1'b0;
    end else begin
      bval_valid_r <= finish && !g_ctx_r.failed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish && !g_ctx_r.failed) begin
      bval_r.base  <= g_ctx_r.base;
      bval_r.lines <= g_ctx_r.lines;
      bval_r.ok    <= wlast_ok;
    end
  end

  // misplaced wlast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else if (finish && !g_ctx_r.failed && !wlast_ok) begin
      err_valid_r <= 1'b1;
    end else if (i_err_ready) begin
      err_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish && !g_ctx_r.failed && !wlast_ok) begin
      err_r.code  <= ERR_WLAST;
      err_r.fatal <= 1'b0;
      err_r.src   <= ESRC_PORT;
      err_r.unit  <= 2'(PORT);
      err_r.id    <= g_ctx_r.id;
      err_r.addr  <= {g_ctx_r.page, g_ctx_r.start};
    end
  end

  assign o_ord_bval_valid = bval_valid_r && i_rst_n;
  assign o_ord_bval       = bval_r;
  assign o_wline_valid    = wline_valid_r && i_rst_n;
  assign o_wline_slice    = wline_slice_r;
  assign o_wline          = wline_r;
  assign o_wdone_valid    = finish;
  assign o_wdone_tag      = g_ctx_r.tag;
  assign o_sent_valid     = send;
  assign o_sent_seq       = line_head.line.seq[ORD_IDX_W-1:0];
  assign o_sent_tag       = line_head.tag;
  assign o_err_valid      = err_valid_r;
  assign o_err            = err_r;
  assign o_idle           = !g_valid_r && ctx_empty && line_empty;

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r[s]) <= XQ_DEPTH)
    else $error("write credit above the queue depth");
  end
  a_ctx_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_valid |-> !ctx_full)
  else $error("context pushed into a full queue");
  a_beat_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs |-> !beat_full)
  else $error("w beat accepted into a full buffer");
  a_sent_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && !g_ctx_r.failed |-> g_sent_r + line_count_t'(push) == g_ctx_r.lines)
  else $error("burst sent a different number of lines than it reserved");
  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> g_sent_r < g_ctx_r.lines)
  else $error("burst sends more lines than it reserved");
  a_line_touch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send |-> line_head.line.port == PORT_W'(PORT))
  else $error("line carries another port");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_valid_r && !i_err_ready |=> err_valid_r && $stable(
      err_r
  ))
  else $error("error event changed while waiting");
  a_line_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(line_count) <= LINE_DEPTH)
  else $error("line queue count out of range");
  a_ctx_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ctx_count) <= CTX_DEPTH)
  else $error("context queue count out of range");
`endif

endmodule
