module bhm_mem
  import bhm_pkg::*;
#(
    parameter int SLICE  = 0,
    parameter int RD_TRK = NUM_RD_TRK,
    parameter int WR_TRK = NUM_WR_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // line reads
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  mrd_req_t i_rd,
    output logic     o_rd_rsp_valid,
    output mrd_rsp_t o_rd_rsp,

    // speculative reads leave at the handshake of their snoop
    input  logic  i_osnp_valid,
    input  logic  i_osnp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  osnp_t i_osnp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  i_osnp_spec,
    output logic  o_spec_room,

    // line writes
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  mwr_req_t i_wr,
    output logic     o_wr_hs_valid,
    output mwr_hs_t  o_wr_hs,
    output logic     o_wr_rsp_valid,
    output mwr_rsp_t o_wr_rsp,

    // axi master
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [  MEM_ID_W-1:0] o_m_awid,
    output logic [    ADDR_W-1:0] o_m_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_awlen,
    output logic [AXI_SIZE_W-1:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    output logic [    DATA_W-1:0] o_m_wdata,
    output logic [    STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    output logic [    STRB_W-1:0] o_m_wuser,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    input  logic [  MEM_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    output logic [  MEM_ID_W-1:0] o_m_arid,
    output logic [    ADDR_W-1:0] o_m_araddr,
    output logic [ AXI_LEN_W-1:0] o_m_arlen,
    output logic [AXI_SIZE_W-1:0] o_m_arsize,
    output logic [           1:0] o_m_arburst,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready,
    input  logic [  MEM_ID_W-1:0] i_m_rid,
    input  logic [    DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,
    input  logic [    STRB_W-1:0] i_m_ruser,

    // status
    output logic     o_err_valid,
    input  logic     i_err_ready,
    output err_evt_t o_err,
    output logic     o_idle
);

  localparam logic [MEM_ID_W-1:0] WRITE_ID = '0;
  localparam logic [AXI_SIZE_W-1:0] LINE_SIZE = AXI_SIZE_W'(LINE_OFFSET_W);

  // the read address table holds the slice's own trackers, read trackers first
  localparam int TRK_COUNT = RD_TRK + WR_TRK;
  localparam int IDX_W = $clog2(TRK_COUNT);

  localparam int NORMAL_DEPTH = 4;
  localparam int NORMAL_CNT_W = $clog2(NORMAL_DEPTH + 1);
  localparam int URGENT_DEPTH = 2;
  localparam int URGENT_CNT_W = $clog2(URGENT_DEPTH + 1);
  localparam int WDATA_DEPTH = 2;
  localparam int LEAD_W = $clog2(WDATA_DEPTH + 3);

  // a read error needs a queue slot, so reads in flight plus queued read errors stay below
  // the read error queue depth
  localparam int RERR_DEPTH = 2 ** $clog2(TRK_COUNT + 64);
  localparam int RERR_CNT_W = $clog2(RERR_DEPTH + 4);
  localparam int READ_CNT_W = $clog2(RERR_DEPTH + 1);

  // speculative reads waiting for the address channel. the room signal reaches the snoop unit's
  // registered ready two cycles late, and up to two snoops wait in its output stage
  localparam int SPEC_DEPTH = 8;
  localparam int SPEC_CNT_W = $clog2(SPEC_DEPTH + 1);
  localparam int SPEC_MARGIN = 5;

  localparam int CPL_DEPTH = WCPL_DEPTH;
  localparam int CPL_CNT_W = $clog2(CPL_DEPTH + 4);

  localparam int ERR_DEPTH = 4;
  localparam int ERR_CNT_W = $clog2(ERR_DEPTH + 1);

  typedef struct packed {
    trk_idx_t   trk;
    mwr_kind_e  kind;
    line_addr_t addr;
  } cpl_t;

  typedef struct packed {
    trk_idx_t   trk;
    mwr_kind_e  kind;
    line_mask_t strb;
    line_mask_t poison;
    line_data_t data;
  } wbeat_t;

  typedef struct packed {
    logic       decerr;
    line_addr_t addr;
  } rerr_t;

  // read address channel
  logic                          rd_ready_r;
  logic                          rd_accept;
  logic                          ar_valid_r;
  mrd_req_t                      ar_r;
  logic                          ar_skid_valid_r;
  mrd_req_t                      ar_skid_r;
  logic                          ar_valid_nxt;
  mrd_req_t                      ar_nxt;
  logic                          ar_skid_valid_nxt;
  mrd_req_t                      ar_skid_nxt;
  logic       [  READ_CNT_W-1:0] read_cnt_r;
  logic       [  READ_CNT_W-1:0] read_cnt_nxt;
  logic                          ar_free;
  logic                          ar_load;

  // speculative reads
  logic                          spec_hs;
  mrd_req_t                      spec_in;
  logic                          spec_push;
  logic                          spec_pop;
  logic                          spec_full;
  logic                          spec_empty;
  mrd_req_t                      spec_head;
  logic       [  SPEC_CNT_W-1:0] spec_count;
  logic                          spec_take;
  logic                          spec_direct;
  logic                          spec_room_r;

  // read data
  logic                          rready_r;
  logic                          r_hs;
  logic                          r_err;
  logic                          rsp_valid_r;
  mrd_rsp_t                      rsp_r;
  logic                          rerr_valid_r;
  logic                          rerr_decerr_r;
  line_addr_t                    rd_addr_q;

  // read error queue
  logic                          rerr_push;
  rerr_t                         rerr_in;
  logic                          rerr_full;
  logic                          rerr_pop;
  logic                          rerr_valid;
  rerr_t                         rerr_head;
  logic       [  RERR_CNT_W-1:0] rerr_count;

  // write queues
  logic                          wr_ready_r;
  logic                          wr_accept;
  logic                          normal_push;
  logic                          normal_pop;
  logic                          normal_full;
  logic                          normal_empty;
  mwr_req_t                      normal_head;
  logic       [NORMAL_CNT_W-1:0] normal_count;
  logic       [NORMAL_CNT_W-1:0] normal_count_nxt;
  logic                          urgent_push;
  logic                          urgent_pop;
  logic                          urgent_full;
  logic                          urgent_empty;
  mwr_req_t                      urgent_head;
  logic       [URGENT_CNT_W-1:0] urgent_count;
  logic       [URGENT_CNT_W-1:0] urgent_count_nxt;

  // write issue
  logic                          issue;
  logic                          wr_direct;
  mwr_req_t                      issue_req;
  logic                          aw_valid_r;
  line_addr_t                    aw_addr_r;
  logic                          w_valid_r;
  wbeat_t                        w_r;
  logic                          aw_hs;
  logic                          w_hs;
  wbeat_t                        issue_beat;
  logic                          w_load;
  logic                          w_bypass;
  logic                          wdata_push;
  logic                          wdata_pop;
  logic                          wdata_full;
  logic                          wdata_empty;
  wbeat_t                        wdata_head;
  logic       [      LEAD_W-1:0] aw_lead_r;
  logic                          w_early_r;
  mwr_hs_t                       w_early_hs_r;
  logic                          w_own_aw;
  logic                          handed_over;
  mwr_hs_t                       handed_hs;
  logic                          wr_hs_valid_r;
  mwr_hs_t                       wr_hs_r;

  // write completions
  logic                          cpl_push;
  cpl_t                          cpl_in;
  logic                          cpl_full;
  logic                          cpl_valid;
  logic                          cpl_valid_nxt;
  cpl_t                          cpl_head;
  logic       [   CPL_CNT_W-1:0] cpl_count;
  logic                          bready_r;
  logic                          b_hs;
  logic                          b_err;
  logic                          wr_rsp_valid_r;
  mwr_rsp_t                      wr_rsp_r;

  // error events
  logic                          err_push;
  err_evt_t                      err_in;
  logic                          err_pop;
  logic                          err_full;
  logic                          err_empty;
  logic       [   ERR_CNT_W-1:0] err_count;
  logic       [   ERR_CNT_W-1:0] err_count_nxt;

  logic                          idle_r;

  // read requests

  assign o_rd_ready  = rd_ready_r;
  assign rd_accept   = i_rd_valid && rd_ready_r;

  // a speculative read is captured when its snoop's handshake is seen on the fabric channel
  assign spec_hs     = i_osnp_valid && i_osnp_ready && i_osnp_spec;
  assign spec_in     = '{trk: i_osnp.tag.trk, addr: i_osnp.addr};

  // the skid entry goes first, then speculative reads, then the tracker's request
  assign ar_free     = !ar_valid_r || i_m_arready;
  assign spec_take   = ar_free && !ar_skid_valid_r && (!spec_empty || spec_hs);
  assign spec_direct = spec_take && spec_empty;
  assign spec_pop    = spec_take && !spec_empty;
  assign spec_push   = spec_hs && !spec_direct;

  always_comb begin
    ar_valid_nxt      = ar_valid_r;
    ar_nxt            = ar_r;
    ar_skid_valid_nxt = ar_skid_valid_r;
    ar_skid_nxt       = ar_skid_r;
    if (ar_free) begin
      if (ar_skid_valid_r) begin
        ar_valid_nxt      = 1'b1;
        ar_nxt            = ar_skid_r;
        ar_skid_valid_nxt = rd_accept;
        ar_skid_nxt       = i_rd;
      end else if (spec_take) begin
        ar_valid_nxt      = 1'b1;
        ar_nxt            = spec_empty ? spec_in : spec_head;
        ar_skid_valid_nxt = rd_accept;
        ar_skid_nxt       = i_rd;
      end else begin
        ar_valid_nxt = rd_accept;
        ar_nxt       = i_rd;
      end
    end else if (rd_accept) begin
      ar_skid_valid_nxt = 1'b1;
      ar_skid_nxt       = i_rd;
    end
  end

  assign ar_load = ar_free && ar_valid_nxt;

  bhm_fifo #(
      .WIDTH($bits(mrd_req_t)),
      .DEPTH(SPEC_DEPTH)
  ) u_spec_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (spec_push),
      .i_data (spec_in),
      .o_full (spec_full),
      .i_pop  (spec_pop),
      .o_data (spec_head),
      .o_empty(spec_empty),
      .o_count(spec_count)
  );

  // reads counted from acceptance until their data returns clean or their error record leaves
  assign read_cnt_nxt = read_cnt_r + READ_CNT_W'(rd_accept) + READ_CNT_W'(spec_hs)
                        - READ_CNT_W'(r_hs && !r_err) - READ_CNT_W'(rerr_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r      <= 1'b0;
      spec_room_r     <= 1'b0;
      ar_valid_r      <= 1'b0;
      ar_skid_valid_r <= 1'b0;
      read_cnt_r      <= '0;
    end else begin
      rd_ready_r <= !ar_skid_valid_nxt && (read_cnt_nxt < READ_CNT_W'(RERR_DEPTH - SPEC_MARGIN));
      spec_room_r <= (spec_count + SPEC_CNT_W'(spec_push) <= SPEC_CNT_W'(SPEC_DEPTH - SPEC_MARGIN))
                     && (read_cnt_nxt < READ_CNT_W'(RERR_DEPTH - SPEC_MARGIN));
      ar_valid_r <= ar_valid_nxt;
      ar_skid_valid_r <= ar_skid_valid_nxt;
      read_cnt_r <= read_cnt_nxt;
    end
  end

  assign o_spec_room = spec_room_r;

  always_ff @(posedge i_clk) begin
    ar_r      <= ar_nxt;
    ar_skid_r <= ar_skid_nxt;
  end

  assign o_m_arvalid = ar_valid_r;
  assign o_m_arid    = ar_r.trk;
  assign o_m_araddr  = {ar_r.addr, LINE_OFFSET_W'(0)};
  assign o_m_arlen   = '0;
  assign o_m_arsize  = LINE_SIZE;
  assign o_m_arburst = BURST_INCR;

  // read data, never stalled

  assign r_hs  = i_m_rvalid && rready_r;
  assign r_err = i_m_rresp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r     <= 1'b0;
      rsp_valid_r  <= 1'b0;
      rerr_valid_r <= 1'b0;
    end else begin
      rready_r     <= 1'b1;
      rsp_valid_r  <= r_hs;
      rerr_valid_r <= r_hs && r_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_hs) begin
      rsp_r.trk     <= i_m_rid;
      rsp_r.resp    <= axi_resp_e'(i_m_rresp);
      rsp_r.poison  <= i_m_ruser;
      rsp_r.data    <= i_m_rdata;
      rerr_decerr_r <= i_m_rresp[0];
    end
  end

  assign o_m_rready     = rready_r;
  assign o_rd_rsp_valid = rsp_valid_r;
  assign o_rd_rsp       = rsp_r;

  // line of each tracker's read, for error records. the enables are gated by reset because
  // their registers are undefined until the first reset edge, and the table may be smaller than
  // the index range
  bhm_ram_1r1w #(
      .DEPTH(TRK_COUNT),
      .WIDTH(LINE_ADDR_W)
  ) u_rd_addr_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ar_load && i_rst_n),
      .i_wr_addr(IDX_W'(ar_nxt.trk)),
      .i_wr_data(ar_nxt.addr),
      .i_rd_en  (r_hs && r_err && i_rst_n),
      .i_rd_addr(IDX_W'(i_m_rid)),
      .o_rd_data(rd_addr_q)
  );

  assign rerr_push = rerr_valid_r;
  assign rerr_in   = '{decerr: rerr_decerr_r, addr: rd_addr_q};

  bhm_mem_ramq #(
      .WIDTH($bits(rerr_t)),
      .DEPTH(RERR_DEPTH)
  ) u_rerr_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rerr_push),
      .i_data     (rerr_in),
      .o_full     (rerr_full),
      .i_pop      (rerr_pop),
      .o_valid    (rerr_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // read errors are drained from the head, no look-ahead needed
      .o_valid_nxt(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_data     (rerr_head),
      .o_count    (rerr_count)
  );

  // write requests, urgent ones in their own queue

  assign o_wr_ready = wr_ready_r;
  assign wr_accept = i_wr_valid && wr_ready_r;
  assign normal_push = wr_accept && !i_wr.urgent && !wr_direct;
  assign urgent_push = wr_accept && i_wr.urgent && !wr_direct;

  assign normal_count_nxt = normal_count + NORMAL_CNT_W'(normal_push) - NORMAL_CNT_W'(normal_pop);
  assign urgent_count_nxt = urgent_count + URGENT_CNT_W'(urgent_push) - URGENT_CNT_W'(urgent_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_ready_r <= 1'b0;
    else
      wr_ready_r <= (normal_count_nxt < NORMAL_CNT_W'(NORMAL_DEPTH))
                    && (urgent_count_nxt < URGENT_CNT_W'(URGENT_DEPTH));
  end

  bhm_fifo #(
      .WIDTH($bits(mwr_req_t)),
      .DEPTH(NORMAL_DEPTH)
  ) u_normal_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (normal_push),
      .i_data (i_wr),
      .o_full (normal_full),
      .i_pop  (normal_pop),
      .o_data (normal_head),
      .o_empty(normal_empty),
      .o_count(normal_count)
  );

  bhm_fifo #(
      .WIDTH($bits(mwr_req_t)),
      .DEPTH(URGENT_DEPTH)
  ) u_urgent_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (urgent_push),
      .i_data (i_wr),
      .o_full (urgent_full),
      .i_pop  (urgent_pop),
      .o_data (urgent_head),
      .o_empty(urgent_empty),
      .o_count(urgent_count)
  );

  // write issue. aw goes out as soon as its register is free and the data waits in a short queue
  // for the w register, so aw can run ahead of w. a home node that raises wready only for an
  // address it already holds then still takes one write per cycle

  assign aw_hs = aw_valid_r && i_m_awready;
  assign w_hs = w_valid_r && i_m_wready;
  // a write that finds both queues empty is issued in the cycle it is accepted
  assign issue = (!(urgent_empty && normal_empty) || wr_accept) && (!aw_valid_r || i_m_awready)
                 && !wdata_full && !cpl_full;
  assign wr_direct = issue && urgent_empty && normal_empty;
  assign urgent_pop = issue && !urgent_empty;
  assign normal_pop = issue && urgent_empty && !normal_empty;
  assign issue_req = !urgent_empty ? urgent_head : !normal_empty ? normal_head : i_wr;

  assign issue_beat = '{
          trk: issue_req.trk,
          kind: issue_req.kind,
          strb: issue_req.strb,
          poison: issue_req.poison,
          data: issue_req.data
      };

  // w data in aw order, straight into the w register when nothing waits ahead of it
  assign w_load = !w_valid_r || w_hs;
  assign wdata_pop = w_load && !wdata_empty;
  assign w_bypass = issue && w_load && wdata_empty;
  assign wdata_push = issue && !w_bypass;

  bhm_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wdata_push),
      .i_data (issue_beat),
      .o_full (wdata_full),
      .i_pop  (wdata_pop),
      .o_data (wdata_head),
      .o_empty(wdata_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (issue) aw_valid_r <= 1'b1;
      else if (aw_hs) aw_valid_r <= 1'b0;
      if (w_load) w_valid_r <= wdata_pop || w_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) aw_addr_r <= issue_req.addr;
    if (wdata_pop) w_r <= wdata_head;
    else if (w_bypass) w_r <= issue_beat;
  end

  // the data handshake is reported once aw has passed too, because a home node that takes w
  // first cannot order the write before it has the address. w enters its register only after its
  // aw is in the aw register, so a w beat without an aw ahead of it belongs to the aw in the
  // register, and at most one w can pass before its aw
  assign w_own_aw = (aw_lead_r != '0) || aw_hs;
  assign handed_over = (w_hs && w_own_aw) || (aw_hs && w_early_r);
  assign handed_hs = w_early_r ? w_early_hs_r : '{trk: w_r.trk, kind: w_r.kind};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_lead_r     <= '0;
      w_early_r     <= 1'b0;
      wr_hs_valid_r <= 1'b0;
    end else begin
      aw_lead_r <= aw_lead_r + LEAD_W'(aw_hs && !w_early_r) - LEAD_W'(w_hs && w_own_aw);
      if (w_hs && !w_own_aw) w_early_r <= 1'b1;
      else if (aw_hs) w_early_r <= 1'b0;
      wr_hs_valid_r <= handed_over;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_hs && !w_own_aw) w_early_hs_r <= '{trk: w_r.trk, kind: w_r.kind};
    if (handed_over) wr_hs_r <= handed_hs;
  end

  assign o_m_awvalid   = aw_valid_r;
  assign o_m_awid      = WRITE_ID;
  assign o_m_awaddr    = {aw_addr_r, LINE_OFFSET_W'(0)};
  assign o_m_awlen     = '0;
  assign o_m_awsize    = LINE_SIZE;
  assign o_m_awburst   = BURST_INCR;
  assign o_m_wvalid    = w_valid_r;
  assign o_m_wdata     = w_r.data;
  assign o_m_wstrb     = w_r.strb;
  assign o_m_wlast     = 1'b1;
  assign o_m_wuser     = w_r.poison;
  assign o_wr_hs_valid = wr_hs_valid_r;
  assign o_wr_hs       = wr_hs_r;

  // write completions in issue order

  assign cpl_push      = issue;
  assign cpl_in        = '{trk: issue_req.trk, kind: issue_req.kind, addr: issue_req.addr};
  assign b_hs          = i_m_bvalid && bready_r;
  assign b_err         = i_m_bresp[1];

  bhm_mem_ramq #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (cpl_push),
      .i_data     (cpl_in),
      .o_full     (cpl_full),
      .i_pop      (b_hs),
      .o_valid    (cpl_valid),
      .o_valid_nxt(cpl_valid_nxt),
      .o_data     (cpl_head),
      .o_count    (cpl_count)
  );

  // b is taken only with a completion at the head and room for its error record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r       <= 1'b0;
      wr_rsp_valid_r <= 1'b0;
    end else begin
      bready_r       <= cpl_valid_nxt && (err_count_nxt < ERR_CNT_W'(ERR_DEPTH));
      wr_rsp_valid_r <= b_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_hs)
      wr_rsp_r <= '{trk: cpl_head.trk, kind: cpl_head.kind, resp: axi_resp_e'(i_m_bresp)};
  end

  assign o_m_bready     = bready_r;
  assign o_wr_rsp_valid = wr_rsp_valid_r;
  assign o_wr_rsp       = wr_rsp_r;

  // error events, a write error ahead of a queued read error

  assign rerr_pop       = rerr_valid && !(b_hs && b_err) && !err_full;
  assign err_push       = (b_hs && b_err) || rerr_pop;
  assign err_pop        = !err_empty && i_err_ready;
  assign err_count_nxt  = err_count + ERR_CNT_W'(err_push) - ERR_CNT_W'(err_pop);

  always_comb begin
    err_in = '{
        code: ERR_MEM_SLVERR,
        fatal: 1'b0,
        src: ESRC_SLICE,
        unit: 2'(SLICE),
        id: '0,
        addr: '0
    };
    if (b_hs && b_err) begin
      if (cpl_head.kind == MWR_REFRESH) err_in.code = ERR_REFRESH;
      else if (i_m_bresp[0]) err_in.code = ERR_MEM_DECERR;
      err_in.addr = {cpl_head.addr, LINE_OFFSET_W'(0)};
    end else begin
      if (rerr_head.decerr) err_in.code = ERR_MEM_DECERR;
      err_in.addr = {rerr_head.addr, LINE_OFFSET_W'(0)};
    end
  end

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) idle_r <= 1'b0;
    else
      idle_r <= (read_cnt_r == '0) && !ar_valid_r && !ar_skid_valid_r && spec_empty && !rsp_valid_r
                && normal_empty && urgent_empty && !aw_valid_r && !w_valid_r && wdata_empty
                && (aw_lead_r == '0) && !w_early_r && !wr_hs_valid_r
                && (cpl_count == '0) && !wr_rsp_valid_r && err_empty;
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  logic [TRK_COUNT-1:0] read_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_out_r <= '0;
    end else begin
      if (rd_accept) read_out_r[IDX_W'(i_rd.trk)] <= 1'b1;
      if (spec_hs) read_out_r[IDX_W'(spec_in.trk)] <= 1'b1;
      if (r_hs && (32'(i_m_rid) < TRK_COUNT)) read_out_r[IDX_W'(i_m_rid)] <= 1'b0;
    end
  end

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_accept |-> 32'(i_rd.trk) < TRK_COUNT)
  else $error("read for a tracker out of range");
  a_rd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_accept |-> !read_out_r[IDX_W'(i_rd.trk)])
  else $error("second read for a tracker with one outstanding");
  a_spec_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    spec_hs |-> 32'(spec_in.trk) < RD_TRK && !read_out_r[IDX_W'(spec_in.trk)] &&
                !(rd_accept && i_rd.trk == spec_in.trk))
  else $error("speculative read for a tracker with a read outstanding");
  a_spec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_push |-> !spec_full)
  else $error("speculative read queue overflow");
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_hs |-> 32'(i_m_rid) < TRK_COUNT && read_out_r[IDX_W'(i_m_rid)] && i_m_rlast)
  else $error("r beat for no outstanding read, or not last");
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_hs |-> i_m_bid == WRITE_ID)
  else $error("b with a foreign id");
  a_b_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_hs |-> cpl_valid)
  else $error("b taken without a completion entry");
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arid
  ))
  else $error("ar dropped or changed before its handshake");
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ))
  else $error("aw dropped or changed before its handshake");
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ) && $stable(
      o_m_wuser
  ))
  else $error("w dropped or changed before its handshake");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("error event dropped or changed before its handshake");
  a_err_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> !err_full)
  else $error("error event pushed into a full fifo");
  a_rerr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rerr_count) <= 32'(read_cnt_r))
  else $error("queued read errors not counted as reads");
  a_rerr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rerr_push |-> !rerr_full)
  else $error("read error queue overflow");
  a_wr_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(normal_push && normal_full) && !(urgent_push && urgent_full))
  else $error("write queue overflow");
  a_urgent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !wr_direct |-> issue_req.urgent == !urgent_empty)
  else $error("normal write issued ahead of a queued urgent one");
  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(w_early_r && (aw_lead_r != '0)) && !(w_hs && !w_own_aw && w_early_r))
  else $error("w data out of step with aw");
  a_wdata_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wdata_push |-> !wdata_full)
  else $error("w data pushed into a full queue");
  a_refresh_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_accept && i_wr.kind == MWR_REFRESH |-> i_wr.strb == '1)
  else $error("refresh write without every strobe");
`endif

endmodule
