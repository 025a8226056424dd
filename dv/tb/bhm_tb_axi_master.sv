module bhm_tb_axi_master
  import bhm_tb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  longint       i_cycle,

  output logic         o_awvalid,
  input  logic         i_awready,
  output logic [7:0]   o_awid,
  output logic [47:0]  o_awaddr,
  output logic [7:0]   o_awlen,
  output logic [2:0]   o_awsize,
  output logic [1:0]   o_awburst,
  output logic         o_awlock,
  output logic [19:0]  o_awuser,

  output logic         o_wvalid,
  input  logic         i_wready,
  output logic [511:0] o_wdata,
  output logic [63:0]  o_wstrb,
  output logic         o_wlast,

  input  logic         i_bvalid,
  output logic         o_bready,
  input  logic [7:0]   i_bid,
  input  logic [1:0]   i_bresp,

  output logic         o_arvalid,
  input  logic         i_arready,
  output logic [7:0]   o_arid,
  output logic [47:0]  o_araddr,
  output logic [7:0]   o_arlen,
  output logic [2:0]   o_arsize,
  output logic [1:0]   o_arburst,
  output logic         o_arlock,
  output logic [19:0]  o_aruser,

  input  logic         i_rvalid,
  output logic         o_rready,
  input  logic [7:0]   i_rid,
  input  logic [511:0] i_rdata,
  input  logic [1:0]   i_rresp,
  input  logic         i_rlast,
  input  logic         i_ruser
);

  req_t   aw_q[$];
  req_t   ar_q[$];
  wbeat_t w_q[$];
  int     beats_q[$];
  int     w_allowed;

  // percent of cycles without a new valid or without ready
  int     aw_gap = 0;
  int     w_gap = 0;
  int     ar_gap = 0;
  int     b_stall = 0;
  int     r_stall = 0;
  // once RREADY drops it stays low for 1 to r_hold_max cycles, 0 for single cycles
  int     r_hold_max = 0;
  int     r_hold;
  bit     trace;
  // W beats may go ahead of their AW
  bit     w_early = 1'b0;
  // W beats stop once w_beats reaches this count, -1 for never
  longint w_stop_at = -1;

  // figures
  longint w_beats;
  longint w_lines;
  longint aw_count;
  longint ar_count;
  longint b_count;
  longint r_beats;
  longint r_err;
  longint r_bursts;
  longint rd_lat_max;
  longint rd_lat_last;
  longint rd_lat_sum;
  longint rd_lat_count;
  longint ar_time[256][$];
  bit     r_first[256];
  longint last_ar_cycle;
  // cycles a valid waited for ready
  longint aw_wait;
  longint w_wait;
  longint ar_wait;

  function automatic perf_sample_t sample(bit read);
    perf_sample_t s;
    s.lines = read ? r_beats : w_lines;
    s.bursts = read ? r_bursts : b_count;
    s.addr_wait = read ? ar_wait : aw_wait;
    s.data_wait = read ? 0 : w_wait;
    s.latency_sum = read ? rd_lat_sum : 0;
    s.latency_count = read ? rd_lat_count : 0;
    return s;
  endfunction

  function automatic int idle();
    return aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && !o_awvalid && !o_arvalid &&
           !o_wvalid;
  endfunction

  bhm_tb_rng rng = new(RNG_MASTER + PORT);

  function automatic bit chance(int percent);
    return rng.chance(percent);
  endfunction

  // queue one burst; write data is drawn now so that it differs from the line's current value
  function automatic void push(req_t r);
    if (r.write) begin
      for (int i = 0; i <= r.len; i++) begin
        wbeat_t b;
        longint a = beat_address(r.addr, r.size, r.len, r.burst, i);
        bit [63:0] lanes = lanes_of(a, r.size);
        m_gen_beat(a, r.size, b.data);
        b.strb = lanes;
        if (r.partial) begin
          bit [63:0] m = {$urandom, $urandom};
          m = m & lanes;
          if (m == 0) m = lanes & ~(lanes - 1);
          b.strb = m;
        end
        b.last = r.bad_last == 2 ? 1'b0 : r.bad_last == 1 ? (r.len > 0 ? i == 0 : 1'b0) : i == r.len;
        w_q.push_back(b);
      end
      beats_q.push_back(r.len + 1);
      aw_q.push_back(r);
    end else begin
      ar_q.push_back(r);
    end
  endfunction

  // push a write whose beats carry the given strobes, one per beat
  function automatic void push_strobed(req_t r, bit [63:0] strb[$]);
    for (int i = 0; i <= r.len; i++) begin
      wbeat_t b;
      longint a = beat_address(r.addr, r.size, r.len, r.burst, i);
      m_gen_beat(a, r.size, b.data);
      b.strb = strb[i];
      b.last = i == r.len;
      w_q.push_back(b);
    end
    beats_q.push_back(r.len + 1);
    aw_q.push_back(r);
  endfunction

  task automatic clear();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    beats_q.delete();
    w_allowed = 0;
    for (int i = 0; i < 256; i++) begin
      ar_time[i].delete();
      r_first[i] = 1'b1;
    end
  endtask

  initial begin
    trace = $test$plusargs("trace");
    rd_lat_max = 0;
    clear();
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_arvalid <= 1'b0;
      o_bready  <= 1'b0;
      o_rready  <= 1'b0;
      r_hold = 0;
      clear();
    end else begin
      // handshakes of the edge, writes before reads of the same cycle
      if (o_awvalid && i_awready) begin
        automatic req_t r = aw_q.pop_front();
        automatic int h = m_aw(PORT, r.id, r.addr, r.len, r.size, r.burst, int'(r.lock), r.user);
        if (r.bad_last != 0) m_wlast_fault(h);
        if (trace) $display("%0d port %0d AW id %0d addr %h len %0d size %0d burst %0d user %h", i_cycle, PORT, r.id, r.addr, r.len, r.size, r.burst, r.user);
        w_allowed += beats_q.pop_front();
        aw_count++;
      end
      if (o_arvalid && i_arready) begin
        automatic req_t r = ar_q.pop_front();
        void'(m_ar(PORT, r.id, r.addr, r.len, r.size, r.burst, int'(r.lock), r.user));
        if (trace) $display("%0d port %0d AR id %0d addr %h len %0d size %0d burst %0d user %h", i_cycle, PORT, r.id, r.addr, r.len, r.size, r.burst, r.user);
        ar_time[r.id].push_back(i_cycle);
        last_ar_cycle = i_cycle;
        ar_count++;
      end
      if (o_wvalid && i_wready) begin
        automatic wbeat_t b = w_q.pop_front();
        m_w_beat(PORT, b.data, longint'(b.strb), int'(b.last));
        w_allowed--;
        w_beats++;
        w_lines++;
      end
      if (i_bvalid && o_bready) begin
        m_b(PORT, int'(i_bid), int'(i_bresp));
        if (trace) $display("%0d port %0d B id %0d resp %0d", i_cycle, PORT, i_bid, i_bresp);
        b_count++;
      end
      if (i_rvalid && o_rready) begin
        m_r_beat(PORT, int'(i_rid), i_rdata, int'(i_rresp), int'(i_ruser), int'(i_rlast));
        if (trace) $display("%0d port %0d R id %0d resp %0d last %0d", i_cycle, PORT, i_rid, i_rresp, i_rlast);
        r_beats++;
        if (i_rresp != 0) r_err++;
        if (r_first[i_rid] && ar_time[i_rid].size() > 0) begin
          rd_lat_last = i_cycle - ar_time[i_rid][0];
          if (rd_lat_last > rd_lat_max) rd_lat_max = rd_lat_last;
          rd_lat_sum += rd_lat_last;
          rd_lat_count++;
        end
        r_first[i_rid] = i_rlast;
        if (i_rlast) r_bursts++;
        if (i_rlast && ar_time[i_rid].size() > 0) void'(ar_time[i_rid].pop_front());
      end

      if (o_awvalid && !i_awready) aw_wait++;
      if (o_wvalid && !i_wready) w_wait++;
      if (o_arvalid && !i_arready) ar_wait++;

      // next cycle
      if (!(o_awvalid && !i_awready)) begin
        if (aw_q.size() > 0 && !chance(aw_gap)) begin
          automatic req_t r = aw_q[0];
          o_awvalid <= 1'b1;
          o_awid    <= 8'(r.id);
          o_awaddr  <= 48'(r.addr);
          o_awlen   <= 8'(r.len);
          o_awsize  <= 3'(r.size);
          o_awburst <= 2'(r.burst);
          o_awlock  <= r.lock;
          o_awuser  <= 20'(r.user);
        end else begin
          o_awvalid <= 1'b0;
        end
      end
      if (!(o_wvalid && !i_wready)) begin
        if ((w_early ? w_q.size() > 0 : w_allowed > 0) && !chance(w_gap) &&
            (w_stop_at < 0 || w_beats < w_stop_at)) begin
          o_wvalid <= 1'b1;
          o_wdata  <= w_q[0].data;
          o_wstrb  <= w_q[0].strb;
          o_wlast  <= w_q[0].last;
        end else begin
          o_wvalid <= 1'b0;
        end
      end
      if (!(o_arvalid && !i_arready)) begin
        if (ar_q.size() > 0 && !chance(ar_gap)) begin
          automatic req_t r = ar_q[0];
          o_arvalid <= 1'b1;
          o_arid    <= 8'(r.id);
          o_araddr  <= 48'(r.addr);
          o_arlen   <= 8'(r.len);
          o_arsize  <= 3'(r.size);
          o_arburst <= 2'(r.burst);
          o_arlock  <= r.lock;
          o_aruser  <= 20'(r.user);
        end else begin
          o_arvalid <= 1'b0;
        end
      end
      o_bready <= !chance(b_stall);
      if (r_hold > 0) begin
        r_hold--;
        o_rready <= 1'b0;
      end else if (chance(r_stall)) begin
        if (r_hold_max > 1) r_hold = int'(rng.next() % r_hold_max);
        o_rready <= 1'b0;
      end else begin
        o_rready <= 1'b1;
      end
    end
  end

endmodule
