module tb_port;
  import bhm_pkg::*;

  localparam int PORT = 2;
  localparam int CYCLE_LIMIT = 400_000;
  localparam int BUS_BYTES = 64;
  localparam int SEQ_MOD = 2 ** SEQ_W;

  // error kinds a generated request may carry
  typedef enum int {
    INJ_NONE,
    INJ_CROSS,
    INJ_FIXED_COH,
    INJ_LOCK_COH,
    INJ_NO_WINDOW,
    INJ_BLOCKED,
    INJ_POISON,
    INJ_ILLEGAL,
    INJ_WLAST
  } inject_e;

  class burst_c;
    bit                      is_write;
    int                      num;
    int unsigned             id;
    longint unsigned         addr;
    int unsigned             len;
    int unsigned             size;
    int unsigned             burst;
    bit                      lock;
    bit                      poison;
    bit                      ns;
    bit                      ido;
    bit                      ro;
    int unsigned             req_id;
    inject_e                 inject;

    // expected outcome
    err_code_e               code;
    bit                      fail;
    bit                      fatal;
    axi_resp_e               resp0;
    bit                      snoop;
    longint unsigned         beat_addr     [$];
    int                      lower         [$];
    int                      upper         [$];
    longint unsigned         line_addr     [$];
    int                      line_last_beat[$];
    logic            [511:0] line_data     [$];
    logic            [ 63:0] line_strb     [$];
    int                      line_of_beat  [$];
    bit                      revisit;

    // write data as driven
    logic            [511:0] wdata         [$];
    logic            [ 63:0] wstrb         [$];
    bit                      wlast         [$];
    bit                      wlast_ok;

    // progress
    bit                      accepted;
    int                      hs_cycle;
    int                      base;
    int                      point;
    int                      tag;
    int                      alloc_cycle;
    int                      beats_in;
    int                      lines_sent;
    int                      cpl_left;
    axi_resp_e               cpl_codes     [$];
    int                      rda_count;
    int                      rline_count;
    logic            [511:0] vdata         [$];
    logic            [ 63:0] vpois         [$];
    axi_resp_e               vresp         [$];
    int                      vcycle        [$];
    int                      beats_out;
  endclass

  class entry_c;
    burst_c              b;
    int                  line_num;
    int unsigned         idx;
    bit                  local_only;
    bit                  lined;
    int                  ready_at;
    logic        [511:0] data;
    logic        [ 63:0] pois;
    axi_resp_e           resp;
  endclass

  class wcpl_c;
    int        due;
    int        seq;
    axi_resp_e resp;
    burst_c    b;
  endclass

  // clock, reset and configuration
  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  int cycle;

  // dut ports
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [AXUSER_W-1:0] awuser;
  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [AXUSER_W-1:0] aruser;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [RUSER_W-1:0] ruser;
  logic ord_alloc_valid;
  ord_alloc_t ord_alloc;
  logic ord_bval_valid;
  ord_bval_t ord_bval;
  ord_heads_t ord_heads;
  logic wline_valid;
  logic [SLICE_W-1:0] wline_slice;
  wline_t wline;
  logic [NUM_SLICES-1:0] wline_credit;
  logic rline_valid;
  logic [SLICE_W-1:0] rline_slice;
  rline_t rline;
  logic [NUM_SLICES-1:0] rline_credit;
  logic wcpl_valid;
  wcpl_t wcpl;
  logic rd_alloc_ready;
  logic [RD_IDX_W-1:0] rd_alloc_idx;
  logic rd_alloc_valid;
  rd_alloc_t rd_alloc;
  logic rd_deliver_valid;
  logic rd_deliver_ready;
  rd_deliver_t rd_deliver;
  logic err_valid;
  logic err_ready;
  err_evt_t err;
  port_perf_t perf;
  logic idle;

  bhm_port #(
      .PORT(PORT)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_awvalid         (awvalid),
      .o_awready         (awready),
      .i_awid            (awid),
      .i_awaddr          (awaddr),
      .i_awlen           (awlen),
      .i_awsize          (awsize),
      .i_awburst         (awburst),
      .i_awlock          (awlock),
      .i_awuser          (awuser),
      .i_wvalid          (wvalid),
      .o_wready          (wready),
      .i_wdata           (wdata),
      .i_wstrb           (wstrb),
      .i_wlast           (wlast),
      .o_bvalid          (bvalid),
      .i_bready          (bready),
      .o_bid             (bid),
      .o_bresp           (bresp),
      .i_arvalid         (arvalid),
      .o_arready         (arready),
      .i_arid            (arid),
      .i_araddr          (araddr),
      .i_arlen           (arlen),
      .i_arsize          (arsize),
      .i_arburst         (arburst),
      .i_arlock          (arlock),
      .i_aruser          (aruser),
      .o_rvalid          (rvalid),
      .i_rready          (rready),
      .o_rid             (rid),
      .o_rdata           (rdata),
      .o_rresp           (rresp),
      .o_rlast           (rlast),
      .o_ruser           (ruser),
      .o_ord_alloc_valid (ord_alloc_valid),
      .o_ord_alloc       (ord_alloc),
      .o_ord_bval_valid  (ord_bval_valid),
      .o_ord_bval        (ord_bval),
      .i_ord_heads       (ord_heads),
      .o_wline_valid     (wline_valid),
      .o_wline_slice     (wline_slice),
      .o_wline           (wline),
      .i_wline_credit    (wline_credit),
      .o_rline_valid     (rline_valid),
      .o_rline_slice     (rline_slice),
      .o_rline           (rline),
      .i_rline_credit    (rline_credit),
      .i_wcpl_valid      (wcpl_valid),
      .i_wcpl            (wcpl),
      .i_rd_alloc_ready  (rd_alloc_ready),
      .i_rd_alloc_idx    (rd_alloc_idx),
      .o_rd_alloc_valid  (rd_alloc_valid),
      .o_rd_alloc        (rd_alloc),
      .i_rd_deliver_valid(rd_deliver_valid),
      .o_rd_deliver_ready(rd_deliver_ready),
      .i_rd_deliver      (rd_deliver),
      .o_err_valid       (err_valid),
      .i_err_ready       (err_ready),
      .o_err             (err),
      .o_perf            (perf),
      .o_idle            (idle)
  );

  always #5 clk = ~clk;

  // knobs
  string       test_name;
  int          num_bursts;
  int          aw_pct;
  int          w_pct;
  int          ar_pct;
  int          b_pct;
  int          r_pct;
  int          rda_pct;
  int          err_pct;
  int          head_pct;
  int          write_pct;
  int          cpl_max;
  int          dlv_max;
  int          credit_max;
  int          id_max;
  int          evt_pct;
  int          full_pct;
  bit          poison_fatal;
  int          mode;

  // generated traffic
  burst_c      aw_q          [          $];
  burst_c      w_q           [          $];
  burst_c      ar_q          [          $];
  int          gen_writes;
  int          gen_reads;
  int          burst_num;

  // expectations
  burst_c      exp_alloc     [          $];
  burst_c      exp_bval      [          $];
  burst_c      exp_wline     [          $];
  int          exp_wline_k   [          $];
  burst_c      exp_rda       [          $];
  burst_c      wr_out        [          $];
  burst_c      rd_out        [          $];
  err_evt_t    exp_err       [          $];
  wcpl_c       cpl_pending   [          $];
  entry_c      rd_entries    [          $];
  entry_c      idx_map       [int];
  bit          idx_busy      [   RD_LINES];
  bit          seq_busy      [  ORD_DEPTH];
  bit          tag_live      [ MAX_BURSTS];
  int          ref_tail;
  int          ord_tail;
  int          head;
  int          head_hist     [          $];
  int          class_hist    [NUM_CLASSES] [$];
  int          w_credit_due  [ NUM_SLICES] [$];
  int          r_credit_due  [ NUM_SLICES] [$];
  int          w_inflight    [ NUM_SLICES];
  int          r_inflight    [ NUM_SLICES];
  entry_c      dlv_cur;
  bit          offer_valid;
  int unsigned offer_idx;

  // counters
  int          n_aw;
  int          n_ar;
  int          n_wline;
  int          n_rline;
  int          n_b;
  int          n_rlast;
  int          n_err;
  int          n_revisit;
  int          exp_rlines;
  int          perf_wr_burst;
  int          perf_rd_burst;
  int          perf_wr_line;
  int          perf_rd_line;
  int          stream_first;
  int          stream_last;
  int          stream_lines;
  int          max_rline_lat;
  int          max_r_lat;
  bit          draining;
  int          drain_cycle;
  int          reset_at;
  bit          short_reset;
  int          rst_left;
  int          first_cycle;
  int          drain_at;
  int          drain_len;
  bit          drain_mid;
  int          quiet;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  function automatic logic [511:0] rand_line();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function automatic logic [63:0] rand_mask();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // reference folds, written from the channel definitions
  function automatic int ref_slice(longint unsigned line);
    int s = 0;
    for (int g = 0; g < 16; g++) s = s ^ int'((line >> (2 * g)) & 3);
    return s;
  endfunction

  function automatic int ref_class(int unsigned req_id);
    int c = 0;
    for (int b = 0; b < 16; b++) begin
      if (req_id[b]) c = c ^ (1 << (b % 3));
    end
    return c;
  endfunction

  function automatic bit ref_passed(int h, int point);
    int diff = (point - h + SEQ_MOD) % SEQ_MOD;
    return !(diff >= 1 && diff <= ORD_DEPTH);
  endfunction

  // window table used by every test
  function automatic void set_windows();
    cfg.windows = '0;
    cfg.windows[0] = '{
        enable: 1'b1,
        kind: WIN_COHERENT,
        ns_honour: 1'b1,
        base: 36'h10,
        limit: 36'h4f
    };
    cfg.windows[1] = '{
        enable: 1'b1,
        kind: WIN_NONSNOOP,
        ns_honour: 1'b0,
        base: 36'h50,
        limit: 36'h6f
    };
    cfg.windows[2] = '{
        enable: 1'b1,
        kind: WIN_BLOCKED,
        ns_honour: 1'b0,
        base: 36'h70,
        limit: 36'h77
    };
    cfg.windows[3] = '{
        enable: 1'b1,
        kind: WIN_COHERENT,
        ns_honour: 1'b0,
        base: 36'h40,
        limit: 36'h9f
    };
    cfg.windows[4] = '{
        enable: 1'b0,
        kind: WIN_COHERENT,
        ns_honour: 1'b0,
        base: 36'h0,
        limit: 36'hf_ffff_ffff
    };
    cfg.windows[9] = '{
        enable: 1'b1,
        kind: WIN_NONSNOOP,
        ns_honour: 1'b1,
        base: 36'h8_1234_5a0,
        limit: 36'h8_1234_5af
    };
  endfunction

  function automatic int window_of(longint unsigned page);
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (cfg.windows[w].enable && page >= cfg.windows[w].base && page <= cfg.windows[w].limit)
        return w;
    end
    return -1;
  endfunction

  function automatic longint unsigned pick_page(int kind);
    case (kind)
      0: return longint'($urandom_range(36'h4f, 36'h10));
      1: return longint'($urandom_range(36'h6f, 36'h50));
      2: return longint'($urandom_range(36'h9f, 36'h78));
      3: return 36'h8_1234_5a0 + longint'($urandom_range(15, 0));
      4: return longint'($urandom_range(36'hf, 36'h0));
      default: return longint'($urandom_range(36'h77, 36'h70));
    endcase
  endfunction

  // expected outcome of a burst, from the AXI4 address rules and the error table
  function automatic void reference(burst_c b);
    longint unsigned nb;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned wrap_base;
    longint unsigned a;
    longint unsigned page;
    longint unsigned line;
    bit illegal;
    bit crosses;
    int w;
    longint unsigned lines_seen[$];
    int last_touch[$];
    logic [511:0] ldata[$];
    logic [63:0] lstrb[$];

    nb = (b.size <= 6) ? (64'd1 << b.size) : 64'd128;
    aligned = (b.addr / nb) * nb;
    total = nb * (b.len + 1);
    illegal = b.size > 6 || b.burst == 3 ||
              (b.burst == 2 && !(b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15)) ||
              (b.burst == 2 && aligned != b.addr) || (b.burst == 0 && b.len > 15);
    crosses = b.burst == 1 && ((aligned + total - 1) >> 12) != (b.addr >> 12);
    page = b.addr >> 12;
    w = window_of(page);

    if (illegal) b.code = ERR_ILLEGAL;
    else if (crosses) b.code = ERR_CROSS_4K;
    else if (w < 0 || cfg.windows[w].kind == WIN_BLOCKED) b.code = ERR_DECODE;
    else if (cfg.windows[w].kind == WIN_COHERENT && (b.burst == 0 || b.lock))
      b.code = ERR_FIXED_EXCL;
    else if (b.is_write && b.poison) b.code = ERR_WPOISON;
    else b.code = ERR_NONE;

    b.fatal = b.code == ERR_WPOISON && poison_fatal;
    b.fail  = b.code != ERR_NONE && !(b.code == ERR_WPOISON && !poison_fatal);
    if (b.code == ERR_DECODE) b.resp0 = RESP_DECERR;
    else if (b.code != ERR_NONE) b.resp0 = RESP_SLVERR;
    else b.resp0 = RESP_OKAY;
    b.snoop = w >= 0 && cfg.windows[w].kind == WIN_COHERENT && !(cfg.windows[w].ns_honour && b.ns);

    b.beat_addr.delete();
    b.lower.delete();
    b.upper.delete();
    b.line_addr.delete();
    b.line_last_beat.delete();
    b.line_data.delete();
    b.line_strb.delete();
    b.line_of_beat.delete();
    b.revisit = 1'b0;
    if (illegal) return;

    // beat addresses and byte lanes
    wrap_base = (b.addr / total) * total;
    for (int n = 0; n <= int'(b.len); n++) begin
      longint unsigned an;
      longint unsigned an_aligned;
      if (b.burst == 0 || n == 0) begin
        an = b.addr;
      end else if (b.burst == 1) begin
        an = aligned + n * nb;
      end else begin
        an = wrap_base + ((b.addr - wrap_base + n * nb) % total);
      end
      an_aligned = (an / nb) * nb;
      b.beat_addr.push_back(an);
      b.lower.push_back(int'(an % BUS_BYTES));
      b.upper.push_back(int'(an_aligned % BUS_BYTES + nb - 1));
    end

    // read lines in the order of their first beat; a wrap that comes back to its start line
    // reads it from the same line transaction
    if (!b.is_write) begin
      for (int n = 0; n <= int'(b.len); n++) begin
        int slot = -1;
        line = b.beat_addr[n] >> 6;
        for (int i = 0; i < b.line_addr.size(); i++) if (b.line_addr[i] == line) slot = i;
        if (slot < 0) begin
          b.line_addr.push_back(line);
          slot = b.line_addr.size() - 1;
        end
        b.line_of_beat.push_back(slot);
      end
      b.revisit = b.line_of_beat[b.len] == 0 && b.line_addr.size() > 1;
      return;
    end

    // write lines: bytes merged in beat order, each line sent after its last beat
    for (int n = 0; n <= int'(b.len); n++) begin
      int slot = -1;
      line = b.beat_addr[n] >> 6;
      for (int i = 0; i < lines_seen.size(); i++) if (lines_seen[i] == line) slot = i;
      if (slot < 0) begin
        lines_seen.push_back(line);
        last_touch.push_back(n);
        ldata.push_back('0);
        lstrb.push_back('0);
        slot = lines_seen.size() - 1;
      end
      last_touch[slot] = n;
      for (int lane = b.lower[n]; lane <= b.upper[n]; lane++) begin
        if (b.wstrb[n][lane]) begin
          ldata[slot][lane*8+:8] = b.wdata[n][lane*8+:8];
          lstrb[slot][lane] = 1'b1;
        end
      end
    end
    for (int n = 0; n <= int'(b.len); n++) begin
      for (int i = 0; i < lines_seen.size(); i++) begin
        if (last_touch[i] == n) begin
          b.line_addr.push_back(lines_seen[i]);
          b.line_last_beat.push_back(n);
          b.line_data.push_back(ldata[i]);
          b.line_strb.push_back(lstrb[i]);
        end
      end
    end
  endfunction

  // random request; rejects draws until the request matches the wanted error kind
  function automatic burst_c gen_burst(bit is_write);
    burst_c b;
    inject_e want;
    int tries = 0;
    b = new();
    b.is_write = is_write;
    b.num = burst_num++;
    want = INJ_NONE;
    if (chance(err_pct)) begin
      want = inject_e'($urandom_range(is_write ? INJ_WLAST : INJ_ILLEGAL, INJ_CROSS));
      if (!is_write && want == INJ_POISON) want = INJ_CROSS;
    end
    b.inject = want;
    forever begin
      int region;
      int u;
      tries++;
      if (tries > 1000) begin
        fail("request generator could not meet its constraint");
      end
      b.id = (id_max > 8 && chance(20)) ? $urandom_range(255, 0) : $urandom_range(id_max - 1, 0);
      u = $urandom_range(99, 0);
      b.burst = (u < 70) ? 1 : (u < 85) ? 2 : 0;
      b.size = chance(full_pct) ? 6 : $urandom_range(6, 0);
      if (b.burst == 2) b.len = (1 << $urandom_range(4, 1)) - 1;
      else if (b.burst == 0) b.len = $urandom_range(15, 0);
      else b.len = chance(70) ? $urandom_range(7, 0) : $urandom_range(63, 0);
      b.lock = chance(3);
      b.poison = 1'b0;
      b.ns = chance(30);
      b.ido = chance(50);
      b.ro = chance(50);
      b.req_id = $urandom_range(65535, 0);
      region = (b.burst == 0) ? (chance(50) ? 1 : 3) : $urandom_range(3, 0);
      b.addr = (pick_page(region) << 12) | longint'($urandom_range(4095, 0));
      if (b.burst == 2 || chance(50)) b.addr = (b.addr >> b.size) << b.size;
      case (want)
        INJ_CROSS: begin
          b.burst = 1;
          b.lock  = 1'b0;
          b.len   = $urandom_range(255, 1);
          b.addr  = (b.addr & ~64'hfff) | (64'h1000 - (longint'(b.len) << b.size) / 2);
        end
        INJ_FIXED_COH: begin
          b.burst = 0;
          b.len   = $urandom_range(15, 0);
          b.lock  = 1'b0;
          b.addr  = (pick_page(0) << 12) | longint'($urandom_range(4095, 0));
        end
        INJ_LOCK_COH: begin
          b.lock = 1'b1;
          b.addr = (pick_page(chance(50) ? 0 : 2) << 12) | (b.addr & 64'hfff);
        end
        INJ_NO_WINDOW: b.addr = (pick_page(4) << 12) | (b.addr & 64'hfff);
        INJ_BLOCKED: b.addr = (pick_page(5) << 12) | (b.addr & 64'hfff);
        INJ_POISON: b.poison = 1'b1;
        INJ_ILLEGAL: begin
          u = $urandom_range(3, 0);
          if (u == 0) b.burst = 3;
          else if (u == 1) begin
            b.burst = 2;
            b.len   = 2;
          end else if (u == 2) begin
            b.size = 7;
          end else begin
            b.burst = 0;
            b.len   = $urandom_range(255, 16);
          end
        end
        default: ;
      endcase
      // a wrap that starts inside a line of a larger container and comes back to it
      if (test_name == "wrap" && !is_write && want == INJ_NONE && chance(60)) begin
        b.burst = 2;
        b.lock  = 1'b0;
        b.size  = $urandom_range(5, 3);
        if (b.size == 3) b.len = 15;
        else if (b.size == 4) b.len = chance(50) ? 7 : 15;
        else b.len = (1 << $urandom_range(4, 2)) - 1;
        b.addr = (b.addr >> b.size) << b.size;
        if (b.addr % 64 == 0) b.addr += 64'd1 << b.size;
      end
      if (is_write) begin
        b.wdata.delete();
        b.wstrb.delete();
        b.wlast.delete();
        for (int n = 0; n <= int'(b.len); n++) begin
          b.wdata.push_back(rand_line());
          u = $urandom_range(99, 0);
          b.wstrb.push_back(u < 70 ? '1 : u < 90 ? rand_mask() : 64'h0);
          b.wlast.push_back(n == int'(b.len));
        end
      end
      reference(b);
      if (want == INJ_NONE || want == INJ_WLAST) begin
        if (b.code == ERR_NONE) break;
      end else if (b.code != ERR_NONE) begin
        break;
      end
    end
    b.wlast_ok = 1'b1;
    if (want == INJ_WLAST) begin
      int k = $urandom_range(b.len + 1, 0);
      if (k > int'(b.len)) b.wlast[b.len] = 1'b0;
      else b.wlast[k] = 1'b1;
      b.wlast_ok = b.wlast[b.len];
      for (int n = 0; n < int'(b.len); n++) if (b.wlast[n]) b.wlast_ok = 1'b0;
    end
    return b;
  endfunction

  // long aligned full-line bursts for the line rate measurement
  function automatic burst_c gen_stream(int n);
    burst_c b = new();
    b.is_write = 1'b1;
    b.num = burst_num++;
    b.id = n % 4;
    b.burst = 1;
    b.size = 6;
    b.len = 3;
    b.addr = ((64'h10 + (n / 16) % 48) << 12) | ((n % 16) << 8);
    b.inject = INJ_NONE;
    for (int i = 0; i < 4; i++) begin
      b.wdata.push_back(rand_line());
      b.wstrb.push_back('1);
      b.wlast.push_back(i == 3);
    end
    reference(b);
    b.wlast_ok = 1'b1;
    return b;
  endfunction

  function automatic axi_resp_e rand_cpl_resp(burst_c b);
    int u = $urandom_range(99, 0);
    if (!b.wlast_ok) return RESP_SLVERR;
    if (test_name == "stream") return RESP_OKAY;
    return (u < 96) ? RESP_OKAY : (u < 98) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  // checks of each output channel
  task automatic check_alloc();
    burst_c b;
    if (exp_alloc.size() == 0) fail("ord_alloc with no accepted burst");
    b = exp_alloc.pop_front();
    if (int'(ord_alloc.base) != b.base)
      fail($sformatf("ord_alloc base %0d, expected %0d", ord_alloc.base, b.base));
    if (int'(ord_alloc.lines) != b.line_addr.size()) fail("ord_alloc line count");
    if (ord_alloc.mode != ord_mode_e'(mode)) fail("ord_alloc mode");
    if (ord_alloc.ro != b.ro || ord_alloc.ido != b.ido) fail("ord_alloc attributes");
    if (int'(ord_alloc.class_id) != ref_class(b.req_id)) fail("ord_alloc class");
    if (ord_alloc.snoop != b.snoop) fail("ord_alloc snoop");
    for (int i = 0; i < b.line_addr.size(); i++) begin
      int s = (b.base + i) % ORD_DEPTH;
      if (seq_busy[s]) fail($sformatf("sequence %0d reused before its completion", b.base + i));
      seq_busy[s] = 1'b1;
    end
    if ((b.base + b.line_addr.size() - head + SEQ_MOD) % SEQ_MOD > ORD_DEPTH)
      fail("ordering window overrun");
    b.alloc_cycle = cycle;
    ord_tail = (ord_tail + b.line_addr.size()) % SEQ_MOD;
  endtask

  task automatic check_bval();
    burst_c b;
    if (exp_bval.size() == 0) fail("ord_bval with no finished burst");
    b = exp_bval.pop_front();
    if (!b.accepted || b.alloc_cycle < 0 || b.alloc_cycle >= cycle)
      fail("ord_bval before its ord_alloc");
    if (int'(ord_bval.base) != b.base || int'(ord_bval.lines) != b.line_addr.size())
      fail("ord_bval burst");
    if (b.beats_in != int'(b.len) + 1) fail("ord_bval before every W beat was taken");
    if (ord_bval.ok != b.wlast_ok)
      fail($sformatf("ord_bval ok %0d, expected %0d", ord_bval.ok, b.wlast_ok));
  endtask

  task automatic check_wline();
    burst_c b;
    int k;
    wcpl_c c;
    if (exp_wline.size() == 0) fail("write line with no burst");
    b = exp_wline.pop_front();
    k = exp_wline_k.pop_front();
    if (wline.port != PORT_W'(PORT)) fail("wline port");
    if (longint'(wline.addr) != b.line_addr[k])
      fail($sformatf("wline addr %h, expected %h", wline.addr, b.line_addr[k]));
    if (int'(wline.seq) != (b.base + k) % SEQ_MOD) fail("wline sequence number");
    if (wline.snoop != b.snoop || wline.poison != b.poison || wline.timeout != cfg.timeout)
      fail("wline attributes");
    if (wline.strb != b.line_strb[k])
      fail($sformatf("wline strb %h, expected %h", wline.strb, b.line_strb[k]));
    for (int i = 0; i < 64; i++) begin
      if (wline.strb[i] && wline.data[i*8+:8] != b.line_data[k][i*8+:8])
        fail($sformatf("wline data byte %0d", i));
    end
    if (int'(wline_slice) != ref_slice(b.line_addr[k])) fail("wline slice");
    if (b.beats_in <= b.line_last_beat[k]) fail("wline sent before its last beat");
    if (w_inflight[wline_slice] >= XQ_DEPTH) fail("wline sent without a credit");
    w_inflight[wline_slice]++;
    w_credit_due[wline_slice].push_back(cycle + $urandom_range(credit_max, 1));
    b.lines_sent++;
    if (test_name == "stream") begin
      if (stream_first < 0 && n_wline >= 200) stream_first = cycle;
      if (stream_first >= 0 && stream_lines < 2000) begin
        stream_lines++;
        stream_last = cycle;
      end
    end
    n_wline++;
    c = new();
    c.due = cycle + $urandom_range(cpl_max, 3);
    c.seq = int'(wline.seq);
    c.resp = rand_cpl_resp(b);
    c.b = b;
    cpl_pending.push_back(c);
  endtask

  task automatic check_rda();
    burst_c b;
    entry_c e;
    int k;
    if (exp_rda.size() == 0) fail("rd_alloc with no accepted read");
    b = exp_rda[0];
    k = b.rda_count;
    if (int'(rd_alloc.rd_idx) != int'(offer_idx))
      fail("rd_alloc index differs from the offered one");
    if (rd_alloc.id != AXI_ID_W'(b.id)) fail("rd_alloc id");
    if (k == 0) begin
      if (tag_live[rd_alloc.burst]) fail("rd_alloc burst tag still in use");
      tag_live[rd_alloc.burst] = 1'b1;
      b.tag = int'(rd_alloc.burst);
    end else if (int'(rd_alloc.burst) != b.tag) begin
      fail("rd_alloc burst tag changed within a burst");
    end
    if (int'(rd_alloc.point) != b.point)
      fail($sformatf("rd_alloc point %0d, expected %0d", rd_alloc.point, b.point));
    if (rd_alloc.ido != (mode == ORD_RO_IDO && b.ido)) fail("rd_alloc ido");
    if (int'(rd_alloc.class_id) != ref_class(b.req_id)) fail("rd_alloc class");
    if (b.fail) begin
      if (!rd_alloc.local_only || !rd_alloc.last || rd_alloc.resp != b.resp0)
        fail("rd_alloc of a failed read");
    end else begin
      if (rd_alloc.local_only || rd_alloc.resp != RESP_OKAY) fail("rd_alloc of a good read");
      if (k == b.line_addr.size() - 1 && !rd_alloc.last)
        fail($sformatf("read at %h takes more line entries than the %0d lines it touches", b.addr,
                       b.line_addr.size()));
      if (rd_alloc.last != (k == b.line_addr.size() - 1)) fail("rd_alloc last flag");
    end
    if (idx_busy[rd_alloc.rd_idx]) fail("rd_alloc index in use");
    idx_busy[rd_alloc.rd_idx] = 1'b1;
    e = new();
    e.b = b;
    e.line_num = k;
    e.idx = rd_alloc.rd_idx;
    e.local_only = rd_alloc.local_only;
    e.lined = 1'b0;
    e.ready_at = cycle + 1;
    e.data = '0;
    e.pois = '0;
    e.resp = rd_alloc.resp;
    idx_map[int'(e.idx)] = e;
    rd_entries.push_back(e);
    b.rda_count++;
    if (rd_alloc.last) void'(exp_rda.pop_front());
  endtask

  task automatic check_rline();
    entry_c e;
    burst_c b;
    int u;
    int lat;
    logic [63:0] lanes;
    if (!idx_map.exists(int'(rline.rd_idx))) fail("rline for an index with no entry");
    e = idx_map[int'(rline.rd_idx)];
    b = e.b;
    if (e.local_only || e.lined) fail("rline for a local or already sent entry");
    if (e.line_num != b.rline_count) fail("rline out of line order");
    b.rline_count++;
    if (rline.port != PORT_W'(PORT)) fail("rline port");
    if (longint'(rline.addr) != b.line_addr[e.line_num])
      fail($sformatf("rline addr %h, expected %h", rline.addr, b.line_addr[e.line_num]));
    if (rline.snoop != b.snoop || rline.spec != cfg.spec_en || rline.poison_fatal != cfg.poison_fatal ||
        rline.timeout != cfg.timeout)
      fail("rline attributes");
    if (int'(rline_slice) != ref_slice(b.line_addr[e.line_num])) fail("rline slice");
    if (r_inflight[rline_slice] >= XQ_DEPTH) fail("rline sent without a credit");
    if (!rline.snoop && head_hist.size() >= 3) begin
      bit ido_read = mode == ORD_RO_IDO && b.ido;
      int cls = ref_class(b.req_id);
      int h_new = ido_read ? class_hist[cls][head_hist.size()-1] : head_hist[head_hist.size()-1];
      int h_old = ido_read ? class_hist[cls][head_hist.size()-3] : head_hist[head_hist.size()-3];
      if (!rline.stale && !ref_passed(h_new, b.point))
        fail("non-snooped read not marked stale before its point");
      if (rline.stale && ref_passed(h_old, b.point))
        fail("non-snooped read marked stale after its point");
    end
    if (rline.snoop && rline.stale) fail("snooped read marked stale");
    lanes = '0;
    for (int n = 0; n <= int'(b.len); n++) begin
      if (b.line_of_beat[n] == e.line_num) begin
        for (int lane = b.lower[n]; lane <= b.upper[n]; lane++) lanes[lane] = 1'b1;
      end
    end
    if (span_mask(rline.bytes) != lanes)
      fail($sformatf("rline bytes %0d to %0d, expected the lanes %h", rline.bytes.lo, rline.bytes.hi,
                     lanes));
    r_inflight[rline_slice]++;
    r_credit_due[rline_slice].push_back(cycle + $urandom_range(credit_max, 1));
    e.lined = 1'b1;
    e.ready_at = cycle + $urandom_range(dlv_max, 1);
    u = $urandom_range(99, 0);
    e.resp = (u < 95) ? RESP_OKAY : (u < 98) ? RESP_SLVERR : RESP_DECERR;
    e.data = (e.resp == RESP_OKAY) ? rand_line() : '0;
    e.pois = (e.resp == RESP_OKAY && chance(10)) ? rand_mask() : '0;
    if (e.line_num == 0) begin
      lat = cycle - b.hs_cycle;
      if (lat > max_rline_lat) max_rline_lat = lat;
    end
    n_rline++;
  endtask

  task automatic check_b();
    burst_c b;
    int slot = -1;
    for (int i = 0; i < wr_out.size(); i++) begin
      if (wr_out[i].id == int'(bid)) begin
        slot = i;
        break;
      end
    end
    if (slot < 0) fail($sformatf("B for id %0d with no write outstanding", bid));
    b = wr_out[slot];
    wr_out.delete(slot);
    if (b.beats_in != int'(b.len) + 1) fail("B before every W beat was taken");
    if (b.fail) begin
      if (bresp != b.resp0)
        fail($sformatf("B resp %0d for a failed write, expected %0d", bresp, b.resp0));
    end else begin
      bit ok_code;
      if (b.cpl_left != 0) fail("B before every line completed");
      if (b.code == ERR_WPOISON) begin
        ok_code = bresp == RESP_SLVERR;
      end else if (b.cpl_codes.size() == 0) begin
        ok_code = bresp == RESP_OKAY;
      end else begin
        ok_code = 1'b0;
        foreach (b.cpl_codes[i]) if (bresp == b.cpl_codes[i]) ok_code = 1'b1;
      end
      if (!ok_code) fail($sformatf("B resp %0d does not match the line codes", bresp));
    end
    n_b++;
  endtask

  task automatic check_r();
    burst_c b;
    int slot = -1;
    int n;
    int v;
    logic any;
    for (int i = 0; i < rd_out.size(); i++) begin
      if (rd_out[i].id == int'(rid)) begin
        slot = i;
        break;
      end
    end
    if (slot < 0) fail($sformatf("R for id %0d with no read outstanding", rid));
    b = rd_out[slot];
    n = b.beats_out;
    v = b.fail ? 0 : b.line_of_beat[n];
    if (v >= b.vdata.size()) fail("R beat before its line was delivered");
    if (n == 0 && b.vcycle[0] >= 0 && cycle - b.vcycle[0] > max_r_lat)
      max_r_lat = cycle - b.vcycle[0];
    if (rresp != b.vresp[v]) fail($sformatf("R resp %0d, expected %0d", rresp, b.vresp[v]));
    if (rlast != (n == int'(b.len))) fail("RLAST misplaced");
    if (!b.fail) begin
      any = 1'b0;
      for (int lane = b.lower[n]; lane <= b.upper[n]; lane++) begin
        if (rdata[lane*8+:8] != b.vdata[v][lane*8+:8])
          fail($sformatf("R data lane %0d of beat %0d", lane, n));
        any = any | b.vpois[v][lane];
      end
      if (ruser != any) fail("RUSER poison");
    end else if (ruser != 1'b0) begin
      fail("RUSER set on an error beat");
    end
    b.beats_out++;
    if (rlast) begin
      rd_out.delete(slot);
      n_rlast++;
      if (b.revisit && !b.fail) n_revisit++;
    end
  endtask

  task automatic check_err();
    int slot = -1;
    for (int i = 0; i < exp_err.size(); i++) begin
      if (exp_err[i] == err) begin
        slot = i;
        break;
      end
    end
    if (slot < 0)
      fail($sformatf("unexpected error record code %0d id %0d addr %h", err.code, err.id, err.addr
           ));
    exp_err.delete(slot);
    n_err++;
  endtask

  function automatic err_evt_t make_evt(burst_c b, err_code_e code);
    err_evt_t e;
    e.code = code;
    e.fatal = code == ERR_WPOISON && poison_fatal;
    e.src = ESRC_PORT;
    e.unit = 2'(PORT);
    e.id = AXI_ID_W'(b.id);
    e.addr = ADDR_W'(b.addr);
    return e;
  endfunction

  // one clock edge of the environment
  task automatic tick();
    bit aw_hs = awvalid && awready;
    bit w_hs = wvalid && wready;
    bit ar_hs = arvalid && arready;

    // address handshakes; a read counts writes accepted in its own cycle
    if (aw_hs) begin
      burst_c b = aw_q.pop_front();
      if (draining || (drain_mid && cycle >= drain_at + 2)) fail("aw accepted while draining");
      b.accepted = 1'b1;
      b.hs_cycle = cycle;
      b.alloc_cycle = -1;
      b.cpl_left = b.fail ? 0 : b.line_addr.size();
      if (!b.fail) begin
        b.base   = ref_tail;
        ref_tail = (ref_tail + b.line_addr.size()) % SEQ_MOD;
        exp_alloc.push_back(b);
        for (int k = 0; k < b.line_addr.size(); k++) begin
          exp_wline.push_back(b);
          exp_wline_k.push_back(k);
        end
      end
      if (b.code != ERR_NONE) exp_err.push_back(make_evt(b, b.code));
      wr_out.push_back(b);
      n_aw++;
    end
    if (ar_hs) begin
      burst_c b = ar_q.pop_front();
      if (draining || (drain_mid && cycle >= drain_at + 2)) fail("ar accepted while draining");
      b.accepted = 1'b1;
      b.hs_cycle = cycle;
      b.point = ref_tail;
      if (b.fail) b.line_addr = '{0};
      else exp_rlines += b.line_addr.size();
      exp_rda.push_back(b);
      rd_out.push_back(b);
      if (b.code != ERR_NONE) exp_err.push_back(make_evt(b, b.code));
      n_ar++;
    end
    if (w_hs) begin
      burst_c b = w_q[0];
      if (wdata != b.wdata[b.beats_in]) fail("tb w driver out of step");
      b.beats_in++;
      if (b.beats_in == int'(b.len) + 1) begin
        void'(w_q.pop_front());
        if (!b.fail) begin
          exp_bval.push_back(b);
          if (!b.wlast_ok) exp_err.push_back(make_evt(b, ERR_WLAST));
        end
      end
    end

    // outputs of the port
    if (ord_alloc_valid) check_alloc();
    if (ord_bval_valid) check_bval();
    if (wline_valid) check_wline();
    if (rd_alloc_valid && rd_alloc_ready) check_rda();
    if (rline_valid) check_rline();
    if (bvalid && bready) check_b();
    if (rvalid && rready) check_r();
    if (err_valid && err_ready) check_err();
    // the counters take reset at an edge with reset low, so pulses seen there are not counted
    if (rst_n) begin
      perf_wr_burst += perf.wr_burst;
      perf_rd_burst += perf.rd_burst;
      perf_wr_line += perf.wr_line;
      perf_rd_line += perf.rd_line;
    end

    // delivered line
    if (rd_deliver_valid && rd_deliver_ready) begin
      burst_c b = dlv_cur.b;
      b.vdata.push_back(dlv_cur.data);
      b.vpois.push_back(dlv_cur.pois);
      b.vresp.push_back(dlv_cur.resp);
      b.vcycle.push_back(rvalid ? -1 : cycle);
      idx_busy[dlv_cur.idx] = 1'b0;
      if (b.fail || dlv_cur.line_num == b.line_addr.size() - 1) tag_live[b.tag] = 1'b0;
      idx_map.delete(int'(dlv_cur.idx));
      for (int i = 0; i < rd_entries.size(); i++) begin
        if (rd_entries[i] == dlv_cur) begin
          rd_entries.delete(i);
          break;
        end
      end
      dlv_cur = null;
    end

    // idle must mean nothing outstanding
    if (idle && draining && cycle > drain_cycle + 2 && (wr_out.size() != 0 || rd_out.size() != 0)) begin
      fail("idle with bursts outstanding");
    end

    // ordering head model, class heads spread between head and tail
    if (chance(head_pct) && head != ord_tail) head = (head + 1) % SEQ_MOD;
    head_hist.push_back(head);
    if (head_hist.size() > 8) void'(head_hist.pop_front());
    ord_heads.head <= SEQ_W'(head);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int ch = (head + ((ord_tail - head + SEQ_MOD) % SEQ_MOD) * c / NUM_CLASSES) % SEQ_MOD;
      if (class_hist[c].size() != 0) begin
        int prev = class_hist[c][class_hist[c].size()-1];
        if (((ch - prev + SEQ_MOD) % SEQ_MOD) > ORD_DEPTH) ch = prev;
      end
      class_hist[c].push_back(ch);
      if (class_hist[c].size() > 8) void'(class_hist[c].pop_front());
      ord_heads.class_head[c] <= SEQ_W'(ch);
    end

    // credits, at most one per slice and queue per cycle
    for (int s = 0; s < NUM_SLICES; s++) begin
      bit wc = 1'b0;
      bit rc = 1'b0;
      if (w_credit_due[s].size() != 0 && w_credit_due[s][0] <= cycle) begin
        void'(w_credit_due[s].pop_front());
        w_inflight[s]--;
        wc = 1'b1;
      end
      if (r_credit_due[s].size() != 0 && r_credit_due[s][0] <= cycle) begin
        void'(r_credit_due[s].pop_front());
        r_inflight[s]--;
        rc = 1'b1;
      end
      wline_credit[s] <= wc;
      rline_credit[s] <= rc;
    end

    // one line completion per cycle, in random order among those due
    begin
      int due[$];
      wcpl_valid <= 1'b0;
      foreach (cpl_pending[i]) if (cpl_pending[i].due <= cycle) due.push_back(i);
      if (due.size() != 0) begin
        int pick = due[$urandom_range(due.size()-1, 0)];
        wcpl_c c = cpl_pending[pick];
        cpl_pending.delete(pick);
        wcpl_valid <= 1'b1;
        wcpl.port  <= PORT_W'(PORT);
        wcpl.seq   <= SEQ_W'(c.seq);
        wcpl.resp  <= c.resp;
        seq_busy[c.seq%ORD_DEPTH] = 1'b0;
        c.b.cpl_left--;
        if (c.resp != RESP_OKAY) c.b.cpl_codes.push_back(c.resp);
      end
    end

    // read return: next line per id, heads of the per-id lists only
    if (dlv_cur == null) begin
      entry_c cand[$];
      int seen[int];
      rd_deliver_valid <= 1'b0;
      foreach (rd_entries[i]) begin
        entry_c e = rd_entries[i];
        if (!seen.exists(int'(e.b.id))) begin
          seen[int'(e.b.id)] = 1;
          if ((e.local_only || e.lined) && e.ready_at <= cycle) cand.push_back(e);
        end
      end
      if (cand.size() != 0 && chance(80)) begin
        entry_c e = cand[$urandom_range(cand.size()-1, 0)];
        dlv_cur = e;
        rd_deliver_valid  <= 1'b1;
        rd_deliver.rd_idx <= RD_IDX_W'(e.idx);
        rd_deliver.burst  <= BURST_TAG_W'(e.b.tag);
        rd_deliver.last   <= e.b.fail || e.line_num == e.b.line_addr.size() - 1;
        rd_deliver.resp   <= e.resp;
        rd_deliver.poison <= e.pois;
        rd_deliver.data   <= e.data;
      end
    end

    // rd_alloc index offer, kept until it is taken
    if (!offer_valid || (rd_alloc_valid && rd_alloc_ready)) begin
      int tries = 0;
      offer_valid = 1'b0;
      while (tries < 16 && !offer_valid) begin
        int i = $urandom_range(RD_LINES - 1, 0);
        if (!idx_busy[i] && !(rd_alloc_valid && rd_alloc_ready && i == int'(rd_alloc.rd_idx))) begin
          offer_idx   = i;
          offer_valid = 1'b1;
        end
        tries++;
      end
    end
    // once offered, an index stays offered until it is taken
    rd_alloc_idx   <= RD_IDX_W'(offer_idx);
    rd_alloc_ready <= offer_valid && ((rd_alloc_ready && !(rd_alloc_valid && rd_alloc_ready)) ||
                                      chance(rda_pct));

    // address channels
    if (!awvalid || aw_hs) begin
      awvalid <= 1'b0;
      if (aw_q.size() != 0 && !draining && chance(aw_pct)) begin
        burst_c b = aw_q[0];
        awvalid <= 1'b1;
        awid <= AXI_ID_W'(b.id);
        awaddr <= ADDR_W'(b.addr);
        awlen <= AXI_LEN_W'(b.len);
        awsize <= AXI_SIZE_W'(b.size);
        awburst <= 2'(b.burst);
        awlock <= b.lock;
        awuser <= {b.poison, b.ns, b.ido, b.ro, 16'(b.req_id)};
      end
    end
    if (!arvalid || ar_hs) begin
      arvalid <= 1'b0;
      if (ar_q.size() != 0 && !draining && chance(ar_pct)) begin
        burst_c b = ar_q[0];
        arvalid <= 1'b1;
        arid <= AXI_ID_W'(b.id);
        araddr <= ADDR_W'(b.addr);
        arlen <= AXI_LEN_W'(b.len);
        arsize <= AXI_SIZE_W'(b.size);
        arburst <= 2'(b.burst);
        arlock <= b.lock;
        aruser <= {1'b0, b.ns, b.ido, b.ro, 16'(b.req_id)};
      end
    end

    // write data, free to run ahead of its address
    if (!wvalid || w_hs) begin
      wvalid <= 1'b0;
      if (w_q.size() != 0 && chance(w_pct)) begin
        burst_c b = w_q[0];
        wvalid <= 1'b1;
        wdata  <= b.wdata[b.beats_in];
        wstrb  <= b.wstrb[b.beats_in];
        wlast  <= b.wlast[b.beats_in];
      end
    end

    bready <= chance(b_pct);
    rready <= chance(r_pct);
    err_ready <= chance(evt_pct);
  endtask

  // reset abandons every outstanding transfer on both sides
  task automatic clear_env();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    exp_alloc.delete();
    exp_bval.delete();
    exp_wline.delete();
    exp_wline_k.delete();
    exp_rda.delete();
    wr_out.delete();
    rd_out.delete();
    exp_err.delete();
    cpl_pending.delete();
    rd_entries.delete();
    idx_map.delete();
    head_hist.delete();
    for (int c = 0; c < NUM_CLASSES; c++) class_hist[c].delete();
    for (int i = 0; i < RD_LINES; i++) idx_busy[i] = 1'b0;
    for (int i = 0; i < ORD_DEPTH; i++) seq_busy[i] = 1'b0;
    for (int i = 0; i < MAX_BURSTS; i++) tag_live[i] = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      w_credit_due[s].delete();
      r_credit_due[s].delete();
      w_inflight[s] = 0;
      r_inflight[s] = 0;
    end
    ref_tail = 0;
    ord_tail = 0;
    head = 0;
    dlv_cur = null;
    offer_valid = 1'b0;
    n_aw = 0;
    n_ar = 0;
    n_wline = 0;
    n_rline = 0;
    exp_rlines = 0;
    perf_wr_burst = 0;
    perf_rd_burst = 0;
    perf_wr_line = 0;
    perf_rd_line = 0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    bready <= 1'b0;
    rready <= 1'b0;
    err_ready <= 1'b0;
    rd_alloc_ready <= 1'b0;
    rd_deliver_valid <= 1'b0;
    wcpl_valid <= 1'b0;
    wline_credit <= '0;
    rline_credit <= '0;
    ord_heads <= '0;
  endtask

  // from the first edge with reset low, every valid and ready output is low
  task automatic check_quiet_in_reset();
    if (awready || wready || arready || rd_deliver_ready || bvalid || rvalid || ord_alloc_valid ||
        ord_bval_valid || wline_valid || rline_valid || rd_alloc_valid || err_valid)
      fail("port output active in reset");
  endtask

  // a write, its data and a read presented in the first cycle after reset
  task automatic first_traffic();
    int aw_keep = aw_pct;
    int w_keep = w_pct;
    int ar_keep = ar_pct;
    if (aw_q.size() == 0) begin
      burst_c b = gen_burst(1'b1);
      aw_q.push_back(b);
      w_q.push_back(b);
      gen_writes++;
    end
    if (ar_q.size() == 0) begin
      ar_q.push_back(gen_burst(1'b0));
      gen_reads++;
    end
    gen_traffic();
    aw_pct = 100;
    w_pct  = 100;
    ar_pct = 100;
    tick();
    aw_pct = aw_keep;
    w_pct  = w_keep;
    ar_pct = ar_keep;
  endtask

  // traffic generation keeps a few requests queued on each channel
  task automatic gen_traffic();
    while ((gen_writes + gen_reads < num_bursts) && (aw_q.size() < 4 || ar_q.size() < 4)) begin
      if (test_name == "latency") begin
        if (ar_q.size() != 0 || rd_out.size() != 0 || exp_rda.size() != 0) break;
        ar_q.push_back(gen_burst(1'b0));
        gen_reads++;
      end else if (test_name == "stream") begin
        burst_c b = gen_stream(gen_writes);
        aw_q.push_back(b);
        w_q.push_back(b);
        gen_writes++;
      end else if (chance(write_pct)) begin
        burst_c b;
        if (aw_q.size() >= 4) break;
        b = gen_burst(1'b1);
        aw_q.push_back(b);
        w_q.push_back(b);
        gen_writes++;
      end else begin
        if (ar_q.size() >= 4) break;
        ar_q.push_back(gen_burst(1'b0));
        gen_reads++;
      end
    end
  endtask

  function automatic int arg(string name, int default_value);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return default_value;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    num_bursts   = arg("bursts", 3000);
    aw_pct       = arg("aw", 70);
    w_pct        = arg("w", 80);
    ar_pct       = arg("ar", 70);
    b_pct        = arg("b", 70);
    r_pct        = arg("r", 70);
    rda_pct      = arg("rda", 80);
    err_pct      = arg("errors", 10);
    head_pct     = arg("head", 60);
    write_pct    = arg("writes", 50);
    cpl_max      = arg("cpl", 40);
    dlv_max      = arg("dlv", 20);
    credit_max   = arg("credit", 6);
    id_max       = arg("ids", 8);
    evt_pct      = arg("evt", 60);
    poison_fatal = 1'(arg("fatal", 0));
    mode         = arg("mode", 0);
    full_pct     = arg("full", 50);
    reset_at     = arg("reset_at", 0);
    short_reset  = 1'(arg("short_reset", 0));
    drain_at     = arg("drain_at", 0);
    drain_len    = arg("drain_len", 2000);
    rst_left     = 0;
    first_cycle  = -1;
    drain_mid    = 1'b0;
    quiet        = 0;

    cfg          = '0;
    set_windows();
    cfg.spec_en = 1'(arg("spec", 1));
    cfg.poison_fatal = poison_fatal;
    cfg.timeout = TIMEOUT_W'(arg("timeout", 300));
    cfg.drain_req = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++)
    cfg.ord_mode[p] = (p == PORT) ? ord_mode_e'(mode) : ORD_STRICT;

    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    err_ready = 0;
    wline_credit = '0;
    rline_credit = '0;
    wcpl_valid = 0;
    wcpl = '0;
    rd_alloc_ready = 0;
    rd_alloc_idx = '0;
    rd_deliver_valid = 0;
    rd_deliver = '0;
    ord_heads = '0;
    ref_tail = 0;
    ord_tail = 0;
    head = 0;
    stream_first = -1;
    n_revisit = 0;
    exp_rlines = 0;
    stream_last = 0;
    stream_lines = 0;
    max_rline_lat = 0;
    max_r_lat = 0;
    draining = 0;
    offer_valid = 0;
    dlv_cur = null;
    for (int s = 0; s < NUM_SLICES; s++) begin
      w_inflight[s] = 0;
      r_inflight[s] = 0;
    end

    rst_n = 1'b0;
    cycle = 0;
    if (short_reset) begin
      // one reset edge from random state, with a drain request standing in for the register
      // file's value from before its own reset, and a burst on every channel in the next cycle
      cfg.drain_req = 1'b1;
      @(posedge clk);
      check_quiet_in_reset();
      rst_n <= 1'b1;
      cfg.drain_req <= 1'b0;
      first_cycle = 1;
      first_traffic();
    end else begin
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end

    // traffic, then drain
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) fail("cycle watchdog expired");

      // reset in mid-traffic: nothing active while it lasts, ready in the first cycle after it
      if (rst_left > 0) begin
        check_quiet_in_reset();
        rst_left--;
        if (rst_left == 0) begin
          rst_n <= 1'b1;
          first_cycle = cycle + 1;
          if (short_reset) begin
            cfg.drain_req <= 1'b0;
            first_traffic();
          end else begin
            gen_traffic();
            tick();
          end
        end
        continue;
      end
      if (reset_at > 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
        rst_left = short_reset ? 1 : 3;
        if (short_reset) cfg.drain_req <= 1'b1;
        clear_env();
        continue;
      end
      if (cycle == first_cycle && !(awready && wready && arready && rd_deliver_ready))
        fail("port not ready in the first cycle after reset");
      if (cycle == first_cycle && short_reset && !(awvalid && wvalid && arvalid))
        fail("tb did not present aw, w and ar in the first cycle after reset");

      // drain window in mid-traffic
      if (drain_at > 0 && cycle == drain_at) begin
        cfg.drain_req <= 1'b1;
        drain_mid = 1'b1;
        quiet = 0;
      end
      if (drain_mid) begin
        quiet = (wr_out.size() == 0 && rd_out.size() == 0) ? quiet + 1 : 0;
        if (cycle == drain_at + drain_len) begin
          if (quiet < 8) fail("drain window too short for the port to empty");
          if (!idle) fail("port not idle while drained");
          cfg.drain_req <= 1'b0;
        end
        if (cycle > drain_at + drain_len + 1) drain_mid = 1'b0;
      end

      gen_traffic();
      tick();
      if (!draining && gen_writes + gen_reads >= num_bursts && aw_q.size() == 0 && ar_q.size() == 0 &&
          w_q.size() == 0) begin
        draining = 1'b1;
        drain_cycle = cycle;
        cfg.drain_req <= 1'b1;
      end
      if (draining && wr_out.size() == 0 && rd_out.size() == 0 && exp_err.size() == 0 && idle &&
          cycle > drain_cycle + 4)
        break;
    end

    // totals
    if (exp_alloc.size() != 0 || exp_bval.size() != 0 || exp_wline.size() != 0 || exp_rda.size() != 0)
      fail("expected port outputs never came");
    if (perf_wr_burst != n_aw || perf_rd_burst != n_ar || perf_wr_line != n_wline || perf_rd_line != n_rline)
      fail("performance pulses do not match the traffic");
    if (n_rline != exp_rlines)
      fail($sformatf("%0d read lines sent for reads that touch %0d lines", n_rline, exp_rlines));
    if (test_name == "wrap") begin
      $display("%0d of %0d reads came back to their start line", n_revisit, n_ar);
      if (n_revisit < n_ar / 4) fail("too few wrap reads that come back to their start line");
    end
    if (test_name == "stream") begin
      real rate;
      rate = real'(stream_lines) / real'(stream_last - stream_first + 1);
      $display("write line rate %0.3f lines per cycle over %0d lines", rate, stream_lines);
      if (stream_lines < 2000 || rate < 0.76) fail("write line rate below 0.76 lines per cycle");
    end
    if (test_name == "latency") begin
      $display("AR to rline %0d cycles, deliver to R %0d cycles", max_rline_lat, max_r_lat);
      if (max_rline_lat > 2) fail("AR to rline latency above 2 cycles");
      if (max_r_lat > 1) fail("deliver to R latency above 1 cycle");
    end
    $display(
        "%0d writes, %0d reads, %0d write lines, %0d read lines, %0d error records, %0d cycles",
        n_aw, n_ar, n_wline, n_rline, n_err, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
