module bhm_tb_mem
  import bhm_tb_pkg::*;
#(
  parameter int SLICE = 0
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  longint       i_cycle,

  input  logic         i_awvalid,
  output logic         o_awready,
  input  logic [7:0]   i_awid,
  input  logic [47:0]  i_awaddr,
  input  logic [7:0]   i_awlen,
  input  logic [2:0]   i_awsize,
  input  logic [1:0]   i_awburst,

  input  logic         i_wvalid,
  output logic         o_wready,
  input  logic [511:0] i_wdata,
  input  logic [63:0]  i_wstrb,
  input  logic         i_wlast,
  input  logic [63:0]  i_wuser,

  output logic         o_bvalid,
  input  logic         i_bready,
  output logic [7:0]   o_bid,
  output logic [1:0]   o_bresp,

  input  logic         i_arvalid,
  output logic         o_arready,
  input  logic [7:0]   i_arid,
  input  logic [47:0]  i_araddr,
  input  logic [7:0]   i_arlen,
  input  logic [2:0]   i_arsize,
  input  logic [1:0]   i_arburst,

  output logic         o_rvalid,
  input  logic         i_rready,
  output logic [7:0]   o_rid,
  output logic [511:0] o_rdata,
  output logic [1:0]   o_rresp,
  output logic         o_rlast,
  output logic [63:0]  o_ruser
);

  typedef struct {
    int         id;
    longint     line;
    longint     due;
    bit [511:0] data;
    bit [63:0]  poison;
    int         resp;
    longint     t_req;
  } mrsp_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit [63:0]  user;
  } wbeat_t;

  int     rd_latency = 160;
  int     rd_jitter = 0;
  int     b_latency = 20;
  // percent of cycles with ready low
  int     aw_stall = 0;
  int     w_stall = 0;
  int     ar_stall = 0;
  // W held back while this line is addressed, for as long as hold_w is set. WREADY then waits for
  // the AW of the next W, because the line of a W ahead of its AW is not known
  bit     hold_w = 1'b0;
  longint hold_line = -1;
  // R and B answers held back while set, the requests still accepted
  bit     hold_r = 1'b0;
  bit     hold_b = 1'b0;
  // error injection: every n-th read or write answers with the code, 0 is off
  int     rd_err_every = 0;
  int     wr_err_every = 0;
  int     err_code = 2;
  // every n-th refresh write (one that carries no device write) answers with the code
  int     refresh_err_every = 0;
  longint refreshes;
  // error answers given, by MEM_READ, MEM_WRITEBACK and MEM_REFRESH
  longint err_count[3];
  // longest round trip (AR handshake to R, data handshake to B) and longest run of a write
  // presented with AWREADY or WREADY low
  longint trip_max;
  longint aw_run;
  longint w_run;
  longint stall_max;
  // every error answer: the cycle of its request and its line
  longint err_log_t[$];
  longint err_log_line[$];

  mrsp_t  aw_q[$];
  wbeat_t w_q[$];
  mrsp_t  b_q[$];
  mrsp_t  r_q[$];
  int     r_cur;
  bit     rready_seen;
  longint writes;
  longint reads;
  longint last_ar_cycle;
  bit     trace = $test$plusargs("trace");
  longint last_r_cycle;

  bhm_tb_rng rng = new(RNG_MEMORY + SLICE);

  function automatic bit chance(int percent);
    return rng.chance(percent);
  endfunction

  // the code of the first queued error of this kind, taken off the queue, or 0
  function automatic int take_fault(int kind);
    foreach (mem_faults_queued[i])
      if (mem_faults_queued[i].kind == kind) begin
        automatic int code = mem_faults_queued[i].code;
        mem_faults_queued.delete(i);
        return code;
      end
    return 0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_q.delete();
      rready_seen = 1'b0;
    end else begin
      if (i_awvalid && o_awready) begin
        mrsp_t m;
        if (i_awid != 0) m_fail($sformatf("slice %0d memory AWID %0d, expected 0", SLICE, i_awid));
        m.id = int'(i_awid);
        m.line = longint'(i_awaddr) >> 6;
        if (i_awlen != 0 || i_awsize != 6 || i_awburst != 1 || i_awaddr[5:0] != 0)
          m_fail($sformatf("slice %0d memory AW is not one 64-byte INCR beat (addr %h len %0d size %0d burst %0d)",
                   SLICE, i_awaddr, i_awlen, i_awsize, i_awburst));
        aw_q.push_back(m);
      end
      if (i_wvalid && o_wready) begin
        wbeat_t w;
        if (!i_wlast) m_fail($sformatf("slice %0d memory W without WLAST", SLICE));
        w.data = i_wdata;
        w.strb = i_wstrb;
        w.user = i_wuser;
        w_q.push_back(w);
      end

      // a write takes effect at the later of its AW and W handshakes
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic mrsp_t m = aw_q.pop_front();
        automatic wbeat_t w = w_q.pop_front();
        writes++;
        m_mem_write(SLICE, m.line, w.data, longint'(w.strb), longint'(w.user));
        if (trace) $display("%0d slice %0d memory write line %h strobes %h", i_cycle, SLICE, m.line, w.strb);
        m.due = i_cycle + b_latency;
        m.t_req = i_cycle;
        m.resp = (wr_err_every > 0 && writes % wr_err_every == 0) ? err_code : 0;
        if (m_last_writer(m.line) < 0) begin
          refreshes++;
          if (refresh_err_every > 0 && refreshes % refresh_err_every == 0) m.resp = err_code;
          if (m.resp == 0) m.resp = take_fault(MEM_REFRESH);
          if (m.resp != 0) err_count[MEM_REFRESH]++;
        end else begin
          if (m.resp == 0) m.resp = take_fault(MEM_WRITEBACK);
          if (m.resp != 0) err_count[MEM_WRITEBACK]++;
        end
        if (m.resp != 0) begin
          m_mem_error(m.line, m.resp, 1);
          err_log_t.push_back(i_cycle);
          err_log_line.push_back(m.line);
        end
        b_q.push_back(m);
      end
      if (o_bvalid && i_bready) void'(b_q.pop_front());
      if (o_rvalid && i_rready) begin
        r_q.delete(r_cur);
        last_r_cycle = i_cycle;
      end
      if (i_arvalid && o_arready) begin
        mrsp_t m;
        m.id = int'(i_arid);
        m.line = longint'(i_araddr) >> 6;
        if (i_arlen != 0 || i_arsize != 6 || i_arburst != 1 || i_araddr[5:0] != 0)
          m_fail($sformatf("slice %0d memory AR is not one 64-byte INCR beat (addr %h len %0d size %0d burst %0d)",
                   SLICE, i_araddr, i_arlen, i_arsize, i_arburst));
        for (int i = 0; i < r_q.size(); i++)
          if (r_q[i].id == m.id)
            m_fail($sformatf("slice %0d memory read with ARID %0d while one with that ARID is outstanding", SLICE, m.id));
        if (m.id > 127) m_fail($sformatf("slice %0d memory ARID %0d is not a read tracker index", SLICE, m.id));
        m_mem_read(SLICE, m.line, m.data, m.poison);
        m.t_req = i_cycle;
        last_ar_cycle = i_cycle;
        reads++;
        m.due = i_cycle + rd_latency + (rd_jitter > 0 ? rng.next() % rd_jitter : 0);
        m.resp = (rd_err_every > 0 && reads % rd_err_every == 0) ? err_code : 0;
        if (m.resp == 0) m.resp = take_fault(MEM_READ);
        if (m.resp != 0) begin
          err_count[MEM_READ]++;
          m_mem_error(m.line, m.resp, 0);
          err_log_t.push_back(i_cycle);
          err_log_line.push_back(m.line);
        end
        r_q.push_back(m);
      end

      aw_run = i_awvalid && !o_awready ? aw_run + 1 : 0;
      w_run = i_wvalid && !o_wready ? w_run + 1 : 0;
      if (aw_run > stall_max) stall_max = aw_run;
      if (w_run > stall_max) stall_max = w_run;
      if (!i_rready && rready_seen) m_fail($sformatf("slice %0d memory RREADY low outside reset", SLICE));
      rready_seen = 1'b1;
      o_awready <= !chance(aw_stall);
      o_wready  <= !chance(w_stall) && !(hold_w && (aw_q.size() == 0 || aw_q[0].line == hold_line));
      o_arready <= !chance(ar_stall);
      if (!(o_bvalid && !i_bready)) begin
        if (!hold_b && b_q.size() > 0 && b_q[0].due <= i_cycle + 1) begin
          o_bvalid <= 1'b1;
          if (i_cycle + 1 - b_q[0].t_req > trip_max) trip_max = i_cycle + 1 - b_q[0].t_req;
          o_bid    <= 8'(b_q[0].id);
          o_bresp  <= 2'(b_q[0].resp);
        end else begin
          o_bvalid <= 1'b0;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        automatic int pick = -1;
        for (int i = 0; i < r_q.size(); i++)
          if (r_q[i].due <= i_cycle + 1 && (pick < 0 || r_q[i].due < r_q[pick].due)) pick = i;
        if (pick >= 0 && !hold_r) begin
          r_cur = pick;
          o_rvalid <= 1'b1;
          if (i_cycle + 1 - r_q[pick].t_req > trip_max) trip_max = i_cycle + 1 - r_q[pick].t_req;
          o_rid    <= 8'(r_q[pick].id);
          o_rdata  <= r_q[pick].data;
          o_ruser  <= r_q[pick].poison;
          o_rresp  <= 2'(r_q[pick].resp);
          o_rlast  <= 1'b1;
        end else begin
          o_rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
