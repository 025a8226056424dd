module bhm_tb_loopback
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
#(
  parameter int RD_TRK = NUM_RD_TRK,
  parameter int WR_TRK = NUM_WR_TRK
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // root-port slaves: write address
  input  logic [NUM_PORTS-1:0]                   i_s_awvalid,
  output logic [NUM_PORTS-1:0]                   o_s_awready,
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     i_s_awid,
  input  logic [NUM_PORTS-1:0][ADDR_W-1:0]       i_s_awaddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]    i_s_awlen,
  input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]   i_s_awsize,
  input  logic [NUM_PORTS-1:0][1:0]              i_s_awburst,
  input  logic [NUM_PORTS-1:0]                   i_s_awlock,
  input  logic [NUM_PORTS-1:0][AXUSER_W-1:0]     i_s_awuser,

  // root-port slaves: write data
  input  logic [NUM_PORTS-1:0]                   i_s_wvalid,
  output logic [NUM_PORTS-1:0]                   o_s_wready,
  input  logic [NUM_PORTS-1:0][DATA_W-1:0]       i_s_wdata,
  input  logic [NUM_PORTS-1:0][STRB_W-1:0]       i_s_wstrb,
  input  logic [NUM_PORTS-1:0]                   i_s_wlast,

  // root-port slaves: write response
  output logic [NUM_PORTS-1:0]                   o_s_bvalid,
  input  logic [NUM_PORTS-1:0]                   i_s_bready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     o_s_bid,
  output logic [NUM_PORTS-1:0][1:0]              o_s_bresp,

  // root-port slaves: read address
  input  logic [NUM_PORTS-1:0]                   i_s_arvalid,
  output logic [NUM_PORTS-1:0]                   o_s_arready,
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     i_s_arid,
  input  logic [NUM_PORTS-1:0][ADDR_W-1:0]       i_s_araddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]    i_s_arlen,
  input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]   i_s_arsize,
  input  logic [NUM_PORTS-1:0][1:0]              i_s_arburst,
  input  logic [NUM_PORTS-1:0]                   i_s_arlock,
  input  logic [NUM_PORTS-1:0][AXUSER_W-1:0]     i_s_aruser,

  // root-port slaves: read data
  output logic [NUM_PORTS-1:0]                   o_s_rvalid,
  input  logic [NUM_PORTS-1:0]                   i_s_rready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     o_s_rid,
  output logic [NUM_PORTS-1:0][DATA_W-1:0]       o_s_rdata,
  output logic [NUM_PORTS-1:0][1:0]              o_s_rresp,
  output logic [NUM_PORTS-1:0]                   o_s_rlast,
  output logic [NUM_PORTS-1:0][RUSER_W-1:0]      o_s_ruser,

  // fabric: outbound snoop
  output logic [NUM_SLICES-1:0]                  o_osnp_valid,
  input  logic [NUM_SLICES-1:0]                  i_osnp_ready,
  output logic [NUM_SLICES-1:0][1:0]             o_osnp_type,
  output logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] o_osnp_addr,
  output logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   o_osnp_tag,

  // fabric: combined response
  input  logic [NUM_SLICES-1:0]                  i_cresp_valid,
  input  logic [NUM_SLICES-1:0][1:0]             i_cresp_resp,
  input  logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   i_cresp_tag,

  // fabric: snoop data
  input  logic [NUM_SLICES-1:0]                  i_sdata_valid,
  input  logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   i_sdata_tag,
  input  logic [NUM_SLICES-1:0][DATA_W-1:0]      i_sdata_data,
  input  logic [NUM_SLICES-1:0][STRB_W-1:0]      i_sdata_poison,

  // fabric: inbound snoop
  input  logic [NUM_SLICES-1:0]                  i_isnp_valid,
  output logic [NUM_SLICES-1:0]                  o_isnp_ready,
  input  logic [NUM_SLICES-1:0]                  i_isnp_type,
  input  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] i_isnp_addr,
  input  logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]   i_isnp_tag,

  // fabric: inbound response
  output logic [NUM_SLICES-1:0]                  o_iresp_valid,
  output logic [NUM_SLICES-1:0]                  o_iresp_resp,
  output logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]   o_iresp_tag,

  // memory masters: write address
  output logic [NUM_SLICES-1:0]                  o_m_awvalid,
  input  logic [NUM_SLICES-1:0]                  i_m_awready,
  output logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    o_m_awid,
  output logic [NUM_SLICES-1:0][ADDR_W-1:0]      o_m_awaddr,
  output logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   o_m_awlen,
  output logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  o_m_awsize,
  output logic [NUM_SLICES-1:0][1:0]             o_m_awburst,

  // memory masters: write data
  output logic [NUM_SLICES-1:0]                  o_m_wvalid,
  input  logic [NUM_SLICES-1:0]                  i_m_wready,
  output logic [NUM_SLICES-1:0][DATA_W-1:0]      o_m_wdata,
  output logic [NUM_SLICES-1:0][STRB_W-1:0]      o_m_wstrb,
  output logic [NUM_SLICES-1:0]                  o_m_wlast,
  output logic [NUM_SLICES-1:0][STRB_W-1:0]      o_m_wuser,

  // memory masters: write response
  input  logic [NUM_SLICES-1:0]                  i_m_bvalid,
  output logic [NUM_SLICES-1:0]                  o_m_bready,
  input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    i_m_bid,
  input  logic [NUM_SLICES-1:0][1:0]             i_m_bresp,

  // memory masters: read address
  output logic [NUM_SLICES-1:0]                  o_m_arvalid,
  input  logic [NUM_SLICES-1:0]                  i_m_arready,
  output logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    o_m_arid,
  output logic [NUM_SLICES-1:0][ADDR_W-1:0]      o_m_araddr,
  output logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   o_m_arlen,
  output logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  o_m_arsize,
  output logic [NUM_SLICES-1:0][1:0]             o_m_arburst,

  // memory masters: read data
  input  logic [NUM_SLICES-1:0]                  i_m_rvalid,
  output logic [NUM_SLICES-1:0]                  o_m_rready,
  input  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    i_m_rid,
  input  logic [NUM_SLICES-1:0][DATA_W-1:0]      i_m_rdata,
  input  logic [NUM_SLICES-1:0][1:0]             i_m_rresp,
  input  logic [NUM_SLICES-1:0]                  i_m_rlast,
  input  logic [NUM_SLICES-1:0][STRB_W-1:0]      i_m_ruser,

  // registers
  input  logic                                   i_psel,
  input  logic                                   i_penable,
  input  logic                                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]                  i_paddr,
  input  logic [APB_DATA_W-1:0]                  i_pwdata,
  input  logic [APB_DATA_W/8-1:0]                i_pstrb,
  input  logic [2:0]                             i_pprot,
  output logic                                   o_pready,
  output logic [APB_DATA_W-1:0]                  o_prdata,
  output logic                                   o_pslverr,

  // interrupts
  output logic                                   o_irq_nonfatal,
  output logic                                   o_irq_fatal
);

  // registers
  logic [31:0] win_base[16], win_limit[16], win_ctrl[16];
  logic [31:0] ctrl_r, ord_r;
  logic [31:0] elog_info[$], elog_lo[$], elog_hi[$];
  logic [31:0] first_info, first_lo, first_hi;

  // deliberate faults for checking the testbench, selected by +lb_fault=n
  int fault = 0;
  initial void'($value$plusargs("lb_fault=%d", fault));

  // line held since its snoop handshake, per slice
  bit     held[NUM_SLICES];
  longint held_line[NUM_SLICES];

  function automatic int decode(longint addr, output bit ns_honour);
    longint page = addr >> 12;
    ns_honour = 0;
    for (int i = 0; i < 16; i++)
      if (win_ctrl[i][0] && page >= win_base[i] && page <= win_limit[i]) begin
        ns_honour = win_ctrl[i][3];
        return int'(win_ctrl[i][2:1]);
      end
    return 3;
  endfunction

  function automatic void log_error(int code, int port, int id, longint addr);
    logic [31:0] info = 32'h8000_0000 | code | (port << 6) | (id << 8);
    if (!first_info[31]) begin
      first_info = info;
      first_lo = addr[31:0];
      first_hi = 32'(addr[47:32]);
    end
    elog_info.push_back(info);
    elog_lo.push_back(addr[31:0]);
    elog_hi.push_back(32'(addr[47:32]));
  endfunction

  // apb, one wait state
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pready <= 1'b0;
      o_pslverr <= 1'b0;
      ctrl_r = 1;
      ord_r = 0;
      first_info = 0;
      elog_info.delete();
      elog_lo.delete();
      elog_hi.delete();
      for (int i = 0; i < 16; i++) begin
        win_base[i] = 0;
        win_limit[i] = 0;
        win_ctrl[i] = 0;
      end
    end else begin
      o_pready <= 1'b0;
      o_pslverr <= 1'b0;
      if (i_psel && i_penable && !o_pready) begin
        automatic int a = int'(i_paddr);
        automatic logic [31:0] rd = 0;
        o_pready <= 1'b1;
        if (i_pwrite) begin
          if (a == 12'h010) ctrl_r = i_pwdata;
          else if (a == 12'h01c) ord_r = i_pwdata;
          else if (a == 12'h05c && elog_info.size() > 0) begin
            void'(elog_info.pop_front());
            void'(elog_lo.pop_front());
            void'(elog_hi.pop_front());
          end else if (a == 12'h040 && i_pwdata[31]) first_info = 0;
          else if (a >= 12'h100 && a < 12'h300) begin
            automatic int n = (a - 12'h100) / 32;
            case ((a - 12'h100) % 32)
              0: win_base[n] = i_pwdata;
              8: win_limit[n] = i_pwdata;
              16: win_ctrl[n] = i_pwdata;
              default: ;
            endcase
          end
        end else begin
          case (a)
            12'h010: rd = ctrl_r;
            12'h014: rd = {16'h0, 4'hf, 4'hf, 7'h0, ctrl_r[2]};
            12'h040: rd = first_info;
            12'h044: rd = first_info[31] ? first_lo : 0;
            12'h048: rd = first_info[31] ? first_hi : 0;
            12'h050: rd = elog_info.size() > 0 ? elog_info[0] : 0;
            12'h054: rd = elog_info.size() > 0 ? elog_lo[0] : 0;
            12'h058: rd = elog_info.size() > 0 ? elog_hi[0] : 0;
            default: rd = 0;
          endcase
        end
        o_prdata <= rd;
      end
    end
  end

  // inbound snoops: MISS unless the line is held, then RELEASED once it is written
  typedef struct {
    longint line;
    int     tag;
    bit     was_held;
    longint t_in;
  } in_t;
  in_t in_q[NUM_SLICES][$];
  longint lb_cycle = 0;

  // fault 6 sends a MISS decided on arrival 50 cycles late, so that a snoop of the line issued
  // meanwhile reaches the fabric first
  localparam int LATE_ANSWER = 50;

  always @(posedge i_clk) begin
    lb_cycle++;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!i_rst_n) begin
        o_isnp_ready[s] <= 1'b0;
        o_iresp_valid[s] <= 1'b0;
        in_q[s].delete();
      end else begin
        o_iresp_valid[s] <= 1'b0;
        if (i_isnp_valid[s] && o_isnp_ready[s]) begin
          in_t e;
          e.line = longint'(i_isnp_addr[s]);
          e.tag = int'(i_isnp_tag[s]);
          e.was_held = held[s] && held_line[s] == e.line;
          e.t_in = lb_cycle;
          in_q[s].push_back(e);
        end
        if (in_q[s].size() > 0 &&
            (fault == 6 && !in_q[s][0].was_held ? lb_cycle - in_q[s][0].t_in >= LATE_ANSWER :
             fault == 3 || !(held[s] && held_line[s] == in_q[s][0].line))) begin
          o_iresp_valid[s] <= 1'b1;
          o_iresp_resp[s] <= in_q[s][0].was_held;
          o_iresp_tag[s] <= 8'(in_q[s][0].tag);
          void'(in_q[s].pop_front());
        end
        o_isnp_ready[s] <= in_q[s].size() < 8;
      end
    end
  end

  task automatic do_snoop(int s, int kind, longint line, output int resp, output bit [511:0] data,
                       output bit [63:0] poison);
    o_osnp_valid[s] <= 1'b1;
    o_osnp_type[s] <= 2'(kind);
    o_osnp_addr[s] <= 42'(line);
    o_osnp_tag[s] <= 16'h0001;
    do @(posedge i_clk); while (!i_osnp_ready[s]);
    held[s] = 1'b1;
    held_line[s] = line;
    o_osnp_valid[s] <= 1'b0;
    while (!i_cresp_valid[s]) @(posedge i_clk);
    resp = int'(i_cresp_resp[s]);
    if (resp == 2) begin
      while (!i_sdata_valid[s]) @(posedge i_clk);
      data = i_sdata_data[s];
      poison = i_sdata_poison[s];
    end
  endtask

  int mem_resp;

  task automatic mem_write(int s, longint line, bit [511:0] data, bit [63:0] strb,
                           bit [63:0] poison);
    bit aw_done = 0;
    bit w_done = 0;
    o_m_awvalid[s] <= 1'b1;
    o_m_awid[s] <= '0;
    o_m_awaddr[s] <= 48'(line << 6);
    o_m_awlen[s] <= '0;
    o_m_awsize[s] <= 3'd6;
    o_m_awburst[s] <= 2'd1;
    o_m_wvalid[s] <= 1'b1;
    o_m_wdata[s] <= data;
    o_m_wstrb[s] <= strb;
    o_m_wlast[s] <= 1'b1;
    o_m_wuser[s] <= poison;
    o_m_bready[s] <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge i_clk);
      if (i_m_awready[s] && !aw_done) begin
        aw_done = 1;
        o_m_awvalid[s] <= 1'b0;
      end
      if (i_m_wready[s] && !w_done) begin
        w_done = 1;
        o_m_wvalid[s] <= 1'b0;
      end
    end
    // the write is ordered at the later of its two handshakes, and W may come first
    held[s] = 1'b0;
    while (!i_m_bvalid[s]) @(posedge i_clk);
    mem_resp = int'(i_m_bresp[s]);
  endtask

  task automatic mem_read(int s, longint line, output bit [511:0] data, output bit [63:0] poison);
    o_m_arvalid[s] <= 1'b1;
    o_m_arid[s] <= '0;
    o_m_araddr[s] <= 48'(line << 6);
    o_m_arlen[s] <= '0;
    o_m_arsize[s] <= 3'd6;
    o_m_arburst[s] <= 2'd1;
    o_m_rready[s] <= 1'b1;
    do @(posedge i_clk); while (!i_m_arready[s]);
    o_m_arvalid[s] <= 1'b0;
    while (!i_m_rvalid[s]) @(posedge i_clk);
    data = i_m_rdata[s];
    poison = i_m_ruser[s];
    mem_resp = int'(i_m_rresp[s]);
    if (mem_resp != 0) begin
      data = '0;
      poison = '0;
    end
  endtask

  function automatic int check(longint addr, int len, int size, int burst, bit lock,
                               output bit snoop, input bit ns);
    bit nsh;
    int kind = decode(addr, nsh);
    longint bytes = longint'(1) << size;
    longint last = (addr & ~(bytes - 1)) + bytes * (len + 1) - 1;
    snoop = kind == 0 && !(nsh && ns);
    if (burst == 3 || size > 6 || (burst == 0 && len > 15) ||
        (burst == 2 && ((len != 1 && len != 3 && len != 7 && len != 15) || (addr & (bytes - 1)) != 0)))
      return 13;
    if (burst == 1 && (addr >> 12) != (last >> 12)) return 1;
    if (kind == 3 || kind == 2) return 4;
    if (kind == 0 && (burst == 0 || lock)) return 2;
    return 0;
  endfunction

  task automatic do_write(int p);
    longint addr;
    int id, len, size, burst, user, err, nlines;
    int line_err = 0;
    bit lock, snoop;
    longint lines[$];
    bit [511:0] ldata[$];
    bit [63:0] lstrb[$];
    o_s_awready[p] <= 1'b1;
    @(posedge i_clk);
    o_s_awready[p] <= 1'b0;
    addr = longint'(i_s_awaddr[p]);
    id = int'(i_s_awid[p]);
    len = int'(i_s_awlen[p]);
    size = int'(i_s_awsize[p]);
    burst = int'(i_s_awburst[p]);
    lock = i_s_awlock[p];
    user = int'(i_s_awuser[p]);
    o_s_wready[p] <= 1'b1;
    for (int i = 0; i <= len; i++) begin
      longint a = beat_address(addr, size, len, burst, i);
      bit [63:0] lanes = lanes_of(a, size);
      int slot = -1;
      do @(posedge i_clk); while (!i_s_wvalid[p]);
      for (int k = 0; k < lines.size(); k++) if (lines[k] == a >> 6) slot = k;
      if (slot < 0) begin
        lines.push_back(a >> 6);
        ldata.push_back('0);
        lstrb.push_back('0);
        slot = lines.size() - 1;
      end
      for (int b = 0; b < 64; b++)
        if (lanes[b] && i_s_wstrb[p][b]) begin
          ldata[slot][b*8+:8] = i_s_wdata[p][b*8+:8];
          lstrb[slot][b] = 1'b1;
        end
    end
    o_s_wready[p] <= 1'b0;
    err = check(addr, len, size, burst, lock, snoop, user[18]);
    if (err != 0) log_error(err, p, id, addr);
    else if (user[19]) log_error(5, p, id, addr);
    if (err == 0) begin
      for (int k = 0; k < lines.size(); k++) begin
        int s = m_slice_of(lines[k]);
        bit [511:0] d = ldata[k];
        bit [63:0] st = lstrb[k];
        bit [63:0] po = user[19] ? lstrb[k] : 64'h0;
        if (snoop) begin
          int resp;
          bit [511:0] cd;
          bit [63:0] cp;
          do_snoop(s, &lstrb[k] ? 2 : 1, lines[k], resp, cd, cp);
          if (resp == 2 && !(&lstrb[k]) && fault != 1) begin
            for (int b = 0; b < 64; b++)
              if (!st[b]) begin
                d[b*8+:8] = cd[b*8+:8];
                po[b] = cp[b];
              end
            st = '1;
          end
        end
        if (fault == 5 && k == 0) begin
          o_s_bvalid[p] <= 1'b1;
          o_s_bid[p] <= 8'(id);
          o_s_bresp[p] <= 2'd0;
          do @(posedge i_clk); while (!i_s_bready[p]);
          o_s_bvalid[p] <= 1'b0;
        end
        mem_write(s, lines[k], d, st, po);
        if (mem_resp != 0) line_err = mem_resp;
      end
    end
    if (fault == 5 && err == 0) return;
    o_s_bvalid[p] <= 1'b1;
    o_s_bid[p] <= 8'(id);
    o_s_bresp[p] <= 2'(err == 4 ? 3 : line_err != 0 ? line_err : (err != 0 || user[19]) ? 2 : 0);
    do @(posedge i_clk); while (!i_s_bready[p]);
    o_s_bvalid[p] <= 1'b0;
  endtask

  task automatic do_read(int p);
    longint addr;
    int id, len, size, burst, user, err;
    bit lock, snoop;
    longint cur = -1;
    int rerr = 0;
    bit [511:0] d;
    bit [63:0] po;
    o_s_arready[p] <= 1'b1;
    @(posedge i_clk);
    o_s_arready[p] <= 1'b0;
    addr = longint'(i_s_araddr[p]);
    id = int'(i_s_arid[p]);
    len = int'(i_s_arlen[p]);
    size = int'(i_s_arsize[p]);
    burst = int'(i_s_arburst[p]);
    lock = i_s_arlock[p];
    user = int'(i_s_aruser[p]);
    err = check(addr, len, size, burst, lock, snoop, user[18]);
    if (err != 0) log_error(err, p, id, addr);
    for (int i = 0; i <= len; i++) begin
      longint a = beat_address(addr, size, len, burst, i);
      bit [63:0] lanes = lanes_of(a, size);
      if (err == 0 && (a >> 6 != cur || burst == 0)) begin
        int s = m_slice_of(a >> 6);
        cur = a >> 6;
        if (snoop) begin
          int resp;
          bit [511:0] cd;
          bit [63:0] cp;
          do_snoop(s, 0, cur, resp, cd, cp);
          if (resp == 2 && fault != 4) begin
            d = cd;
            po = cp;
            if (fault != 2) mem_write(s, cur, d, '1, po);
            else held[s] = 1'b0;
            rerr = 0;
          end else begin
            held[s] = 1'b0;
            mem_read(s, cur, d, po);
            rerr = mem_resp;
          end
        end else begin
          mem_read(s, cur, d, po);
          rerr = mem_resp;
        end
      end
      o_s_rvalid[p] <= 1'b1;
      o_s_rid[p] <= 8'(id);
      o_s_rdata[p] <= d;
      o_s_rresp[p] <= 2'(err == 4 ? 3 : err != 0 ? 2 : rerr);
      o_s_rlast[p] <= i == len;
      o_s_ruser[p] <= err == 0 && (po & lanes) != 0;
      do @(posedge i_clk); while (!i_s_rready[p]);
      // one assignment per edge, the next beat of the same line follows at once
      if (i == len || err == 0 && (burst == 0 || beat_address(addr, size, len, burst, i + 1) >> 6 != cur))
        o_s_rvalid[p] <= 1'b0;
    end
  endtask

  initial begin
    o_s_awready = '0; o_s_wready = '0; o_s_bvalid = '0; o_s_arready = '0; o_s_rvalid = '0;
    o_osnp_valid = '0; o_m_awvalid = '0; o_m_wvalid = '0; o_m_bready = '0; o_m_arvalid = '0;
    o_m_rready = '1; o_irq_nonfatal = 1'b0; o_irq_fatal = 1'b0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_s_awvalid[p]) begin
          do_write(p);
          break;
        end
        if (i_s_arvalid[p]) begin
          do_read(p);
          break;
        end
      end
    end
  end

endmodule
