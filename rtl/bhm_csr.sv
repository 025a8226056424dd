module bhm_csr
  import bhm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic                    o_pready,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pslverr,

    // modes and windows
    output cfg_t                  o_cfg,
    input  logic [ NUM_PORTS-1:0] i_port_idle,
    input  logic [NUM_SLICES-1:0] i_slice_idle,

    // counter events
    input port_perf_t  [    NUM_PORTS-1:0] i_port_perf,
    input slice_perf_t [   NUM_SLICES-1:0] i_slice_perf,
    input logic        [NUM_ERR_CODES-1:0] i_err_count,

    // error log
    output logic            o_log_pop,
    input  logic            i_log_valid,
    input  err_evt_t        i_log_head,
    input  logic     [15:0] i_log_overflow,
    output logic            o_first_clear,
    input  logic            i_first_valid,
    input  err_evt_t        i_first_err,
    output logic     [ 1:0] o_irq_enable,
    output logic     [ 1:0] o_irq_clear,
    input  logic     [ 1:0] i_irq_status
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int NUM_CNT = 41;
  localparam int CNT_IDX_W = $clog2(NUM_CNT);
  localparam int CNT_HI_W = CNT_W - APB_DATA_W;
  localparam int CNT_ERR_OFS = 32;
  localparam int CNT_ERR_IDX = 28;
  localparam int PAGE_HI_W = PAGE_ADDR_W - APB_DATA_W;
  localparam logic [1:0] DRAIN_SETTLE = 2'd2;

  // identification values
  localparam logic [31:0] ID_VALUE = 32'h0042_484D;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] HWCFG_VALUE = {
    8'(ERR_QUEUE_DEPTH), 8'(NUM_WINDOWS), 8'(NUM_SLICES), 8'(NUM_PORTS)
  };

  // word offsets
  localparam logic [WORD_W-1:0] W_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] W_VERSION = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] W_HWCFG = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] W_CTRL = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] W_STATUS = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] W_TIMEOUT = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] W_ORD_MODE = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] W_CNT_CTRL = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] W_FIRST_INFO = WORD_W'('h040 >> 2);
  localparam logic [WORD_W-1:0] W_FIRST_ADDR_LO = WORD_W'('h044 >> 2);
  localparam logic [WORD_W-1:0] W_FIRST_ADDR_HI = WORD_W'('h048 >> 2);
  localparam logic [WORD_W-1:0] W_LOG_INFO = WORD_W'('h050 >> 2);
  localparam logic [WORD_W-1:0] W_LOG_ADDR_LO = WORD_W'('h054 >> 2);
  localparam logic [WORD_W-1:0] W_LOG_ADDR_HI = WORD_W'('h058 >> 2);
  localparam logic [WORD_W-1:0] W_LOG_POP = WORD_W'('h05C >> 2);
  localparam logic [WORD_W-1:0] W_LOG_OVERFLOW = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] W_WIN_FIRST = WORD_W'('h100 >> 2);
  localparam logic [WORD_W-1:0] W_WIN_END = WORD_W'('h300 >> 2);
  localparam logic [WORD_W-1:0] W_CNT_FIRST = WORD_W'('h400 >> 2);
  localparam logic [WORD_W-1:0] W_CNT_END = WORD_W'('h600 >> 2);

  // window register fields
  typedef enum logic [2:0] {
    WIN_BASE_LO  = 3'd0,
    WIN_BASE_HI  = 3'd1,
    WIN_LIMIT_LO = 3'd2,
    WIN_LIMIT_HI = 3'd3,
    WIN_CTRL     = 3'd4
  } win_field_e;

  // apb request stage
  logic                          setup;
  logic                          access_r;
  logic                          pready_r;
  logic       [      WORD_W-1:0] word_r;
  logic                          write_r;
  logic       [  APB_DATA_W-1:0] wdata_r;
  logic       [APB_DATA_W/8-1:0] strb_r;

  // request decode
  logic       [  APB_DATA_W-1:0] byte_mask;
  logic       [  APB_DATA_W-1:0] set_bits;
  logic                          in_win;
  logic                          in_cnt;
  logic       [   WIN_IDX_W-1:0] win_idx;
  win_field_e                    win_field;
  logic       [             5:0] cnt_slot;
  logic                          cnt_hi;
  logic                          cnt_mapped;
  logic       [   CNT_IDX_W-1:0] cnt_idx;
  logic                          mapped;
  logic       [  APB_DATA_W-1:0] old_word;
  logic       [  APB_DATA_W-1:0] new_word;
  logic                          write_refused;
  logic                          do_write;
  logic       [  APB_DATA_W-1:0] rdata;

  // registers
  logic                          spec_en_r;
  logic                          poison_fatal_r;
  logic                          drain_req_r;
  logic                          drained_r;
  logic       [             1:0] drain_age_r;
  timeout_t                      timeout_r;
  ord_mode_e  [   NUM_PORTS-1:0] ord_mode_r;
  window_t    [ NUM_WINDOWS-1:0] windows_r;
  logic       [             1:0] irq_enable_r;
  logic       [  APB_DATA_W-1:0] prdata_r;
  logic                          pslverr_r;
  logic                          log_pop_r;
  logic                          first_clear_r;
  logic       [             1:0] irq_clear_r;
  logic                          cnt_clear_r;

  // counter read holding register
  logic       [    CNT_HI_W-1:0] hold_r;
  logic       [   CNT_IDX_W-1:0] hold_idx_r;
  logic                          hold_valid_r;
  logic       [  APB_DATA_W-1:0] cnt_lo;
  logic       [    CNT_HI_W-1:0] cnt_hi_now;

  // error views
  logic       [  APB_DATA_W-1:0] first_info;
  logic       [  APB_DATA_W-1:0] log_info;
  logic       [      ADDR_W-1:0] first_addr;
  logic       [      ADDR_W-1:0] log_addr;

  // apb phases: setup captures the request, access computes it, the second access cycle ends it
  assign setup = i_psel && !i_penable && !access_r && !pready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
      pready_r <= 1'b0;
    end else begin
      access_r <= setup;
      pready_r <= access_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      word_r  <= i_paddr[APB_ADDR_W-1:2];
      write_r <= i_pwrite;
      wdata_r <= i_pwdata;
      strb_r  <= i_pstrb;
    end
  end

  // decode
  always_comb begin
    logic [WIN_IDX_W+2:0] win_word;

    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[b*8+:8] = {8{strb_r[b]}};
    end
    set_bits = wdata_r & byte_mask;

    in_win    = (word_r >= W_WIN_FIRST) && (word_r < W_WIN_END);
    win_word  = (WIN_IDX_W + 3)'(word_r - W_WIN_FIRST);
    win_idx   = win_word[3+:WIN_IDX_W];
    win_field = win_field_e'(win_word[2:0]);

    in_cnt   = (word_r >= W_CNT_FIRST) && (word_r < W_CNT_END);
    cnt_slot = word_r[6:1];
    cnt_hi   = word_r[0];
    if (int'(cnt_slot) < CNT_ERR_IDX) begin
      cnt_mapped = 1'b1;
      cnt_idx    = CNT_IDX_W'(cnt_slot);
    end else if (int'(cnt_slot) > CNT_ERR_OFS && int'(cnt_slot) < CNT_ERR_OFS + NUM_ERR_CODES) begin
      cnt_mapped = 1'b1;
      cnt_idx    = CNT_IDX_W'(int'(cnt_slot) - CNT_ERR_OFS + CNT_ERR_IDX - 1);
    end else begin
      cnt_mapped = 1'b0;
      cnt_idx    = '0;
    end
  end

  bhm_csr_cnt u_cnt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_perf (i_port_perf),
      .i_slice_perf(i_slice_perf),
      .i_err_count (i_err_count),
      .i_clear     (cnt_clear_r),
      .i_rd_idx    (cnt_idx),
      .o_rd_lo     (cnt_lo),
      .o_rd_hi     (cnt_hi_now)
  );

  always_comb begin
    first_info = '0;
    log_info   = '0;
    if (i_first_valid) begin
      first_info = {
        1'b1,
        15'b0,
        i_first_err.id,
        i_first_err.unit,
        i_first_err.src,
        i_first_err.fatal,
        i_first_err.code
      };
    end
    if (i_log_valid) begin
      log_info = {
        1'b1,
        15'b0,
        i_log_head.id,
        i_log_head.unit,
        i_log_head.src,
        i_log_head.fatal,
        i_log_head.code
      };
    end
  end
  assign first_addr = i_first_valid ? i_first_err.addr : '0;
  assign log_addr   = i_log_valid ? i_log_head.addr : '0;

  // read data and the stored word of writable registers
  always_comb begin
    window_t win;

    mapped = 1'b1;
    rdata  = '0;
    win    = windows_r[win_idx];
    if (in_win) begin
      unique case (win_field)
        WIN_BASE_LO:  rdata = win.base[APB_DATA_W-1:0];
        WIN_BASE_HI:  rdata = APB_DATA_W'(win.base[PAGE_ADDR_W-1:APB_DATA_W]);
        WIN_LIMIT_LO: rdata = win.limit[APB_DATA_W-1:0];
        WIN_LIMIT_HI: rdata = APB_DATA_W'(win.limit[PAGE_ADDR_W-1:APB_DATA_W]);
        WIN_CTRL:     rdata = APB_DATA_W'({win.ns_honour, win.kind, win.enable});
        default:      mapped = 1'b0;
      endcase
    end else if (in_cnt) begin
      mapped = cnt_mapped;
      if (cnt_mapped) begin
        if (!cnt_hi) begin
          rdata = cnt_lo;
        end else if (hold_valid_r && hold_idx_r == cnt_idx) begin
          rdata = APB_DATA_W'(hold_r);
        end else begin
          rdata = APB_DATA_W'(cnt_hi_now);
        end
      end
    end else begin
      unique case (word_r)
        W_ID:            rdata = ID_VALUE;
        W_VERSION:       rdata = VERSION_VALUE;
        W_HWCFG:         rdata = HWCFG_VALUE;
        W_CTRL:          rdata = APB_DATA_W'({drain_req_r, poison_fatal_r, spec_en_r});
        W_STATUS:        rdata = APB_DATA_W'({i_slice_idle, i_port_idle, 7'b0, drained_r});
        W_TIMEOUT:       rdata = APB_DATA_W'(timeout_r);
        W_ORD_MODE:      rdata = APB_DATA_W'(ord_mode_r);
        W_CNT_CTRL:      rdata = '0;
        W_FIRST_INFO:    rdata = first_info;
        W_FIRST_ADDR_LO: rdata = first_addr[APB_DATA_W-1:0];
        W_FIRST_ADDR_HI: rdata = APB_DATA_W'(first_addr[ADDR_W-1:APB_DATA_W]);
        W_LOG_INFO:      rdata = log_info;
        W_LOG_ADDR_LO:   rdata = log_addr[APB_DATA_W-1:0];
        W_LOG_ADDR_HI:   rdata = APB_DATA_W'(log_addr[ADDR_W-1:APB_DATA_W]);
        W_LOG_POP:       rdata = '0;
        W_LOG_OVERFLOW:  rdata = APB_DATA_W'(i_log_overflow);
        W_IRQ_STATUS:    rdata = APB_DATA_W'(i_irq_status);
        W_IRQ_ENABLE:    rdata = APB_DATA_W'(irq_enable_r);
        default:         mapped = 1'b0;
      endcase
    end
  end

  // write checks on the value the register would hold
  assign old_word = rdata;
  assign new_word = (old_word & ~byte_mask) | set_bits;

  always_comb begin
    write_refused = 1'b0;
    if (in_win) begin
      write_refused = !drained_r || (win_field == WIN_CTRL && new_word[2:1] == 2'd3);
    end else if (word_r == W_TIMEOUT) begin
      write_refused = (new_word[TIMEOUT_W-1:0] < TIMEOUT_W'(TIMEOUT_MIN)) ||
                      (new_word[TIMEOUT_W-1:0] > TIMEOUT_W'(TIMEOUT_MAX));
    end else if (word_r == W_ORD_MODE) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (new_word[2*p+:2] == 2'd3) write_refused = 1'b1;
      end
    end
  end

  assign do_write = access_r && write_r && mapped && !write_refused;

  // response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pslverr_r <= 1'b0;
    end else begin
      pslverr_r <= access_r && (!mapped || (write_r && write_refused));
    end
  end

  always_ff @(posedge i_clk) begin
    if (access_r) begin
      prdata_r <= (write_r || !mapped) ? '0 : rdata;
    end
  end

  // counter holding register, loaded by every read of a low word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (access_r && !write_r && in_cnt && cnt_mapped && !cnt_hi) begin
      hold_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (access_r && !write_r && in_cnt && cnt_mapped && !cnt_hi) begin
      hold_r     <= cnt_hi_now;
      hold_idx_r <= cnt_idx;
    end
  end

  // mode and control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_en_r      <= 1'b1;
      poison_fatal_r <= 1'b0;
      drain_req_r    <= 1'b0;
      timeout_r      <= timeout_t'(TIMEOUT_MAX);
      ord_mode_r     <= {NUM_PORTS{ORD_STRICT}};
      irq_enable_r   <= '0;
    end else if (do_write && !in_win && !in_cnt) begin
      unique case (word_r)
        W_CTRL: begin
          spec_en_r      <= new_word[0];
          poison_fatal_r <= new_word[1];
          drain_req_r    <= new_word[2];
        end
        W_TIMEOUT:    timeout_r <= new_word[TIMEOUT_W-1:0];
        W_ORD_MODE: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            ord_mode_r[p] <= ord_mode_e'(new_word[2*p+:2]);
          end
        end
        W_IRQ_ENABLE: irq_enable_r <= new_word[1:0];
        default:      ;
      endcase
    end
  end

  // window table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        windows_r[w].enable    <= 1'b0;
        windows_r[w].kind      <= WIN_COHERENT;
        windows_r[w].ns_honour <= 1'b0;
        windows_r[w].base      <= '0;
        windows_r[w].limit     <= '0;
      end
    end else if (do_write && in_win) begin
      unique case (win_field)
        WIN_BASE_LO: windows_r[win_idx].base[APB_DATA_W-1:0] <= new_word;
        WIN_BASE_HI: windows_r[win_idx].base[PAGE_ADDR_W-1:APB_DATA_W] <= new_word[PAGE_HI_W-1:0];
        WIN_LIMIT_LO: windows_r[win_idx].limit[APB_DATA_W-1:0] <= new_word;
        WIN_LIMIT_HI: windows_r[win_idx].limit[PAGE_ADDR_W-1:APB_DATA_W] <= new_word[PAGE_HI_W-1:0];
        WIN_CTRL: begin
          windows_r[win_idx].enable    <= new_word[0];
          windows_r[win_idx].kind      <= win_type_e'(new_word[2:1]);
          windows_r[win_idx].ns_honour <= new_word[3];
        end
        default: ;
      endcase
    end
  end

  // drain handshake
  // a port may still accept a burst in the first cycle of DRAIN_REQ, and its idle bit shows that
  // burst two cycles later, so the idle bits count only from the third cycle of the request on.
  // DRAINED then holds until DRAIN_REQ is cleared, because inbound snoops keep slices busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_age_r <= '0;
      drained_r   <= 1'b0;
    end else begin
      drain_age_r <= !drain_req_r ? '0 : drain_age_r + 2'(drain_age_r != DRAIN_SETTLE);
      drained_r   <= drain_req_r && (drained_r ||
                     (drain_age_r == DRAIN_SETTLE && (&i_port_idle) && (&i_slice_idle)));
    end
  end

  // action pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_pop_r     <= 1'b0;
      first_clear_r <= 1'b0;
      irq_clear_r   <= '0;
      cnt_clear_r   <= 1'b0;
    end else begin
      log_pop_r     <= do_write && word_r == W_LOG_POP && set_bits[0];
      first_clear_r <= do_write && word_r == W_FIRST_INFO && set_bits[31];
      irq_clear_r   <= (do_write && word_r == W_IRQ_STATUS) ? set_bits[1:0] : 2'b00;
      cnt_clear_r   <= do_write && word_r == W_CNT_CTRL && set_bits[0];
    end
  end

  // outputs
  assign o_pready      = pready_r;
  assign o_prdata      = prdata_r;
  assign o_pslverr     = pslverr_r;
  assign o_log_pop     = log_pop_r;
  assign o_first_clear = first_clear_r;
  assign o_irq_clear   = irq_clear_r;
  assign o_irq_enable  = irq_enable_r;

  always_comb begin
    o_cfg.spec_en      = spec_en_r;
    o_cfg.poison_fatal = poison_fatal_r;
    o_cfg.timeout      = timeout_r;
    o_cfg.drain_req    = drain_req_r;
    o_cfg.ord_mode     = ord_mode_r;
    o_cfg.windows      = windows_r;
  end

  // protection type and byte offset are not checked
  logic [4:0] unused_apb;
  assign unused_apb = {i_pprot, i_paddr[1:0]};

`ifndef SYNTHESIS
  a_access_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_r |-> i_psel && i_penable)
  else $error("apb access phase broken off");
  a_ready_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pready_r |-> i_psel && i_penable)
  else $error("apb transfer ended without its access phase");
  a_stable_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access_r |-> i_paddr[APB_ADDR_W-1:2] == word_r && i_pwrite == write_r)
  else $error("apb address changed during a transfer");
  a_drained_ports_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained_r |-> &i_port_idle)
  else $error("port busy while drained");
  a_window_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drained_r |=> $stable(windows_r))
  else $error("window table changed outside the drained state");
  a_timeout_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(timeout_r) >= TIMEOUT_MIN && int'(timeout_r) <= TIMEOUT_MAX)
  else $error("snoop timeout out of range");
`endif

endmodule
