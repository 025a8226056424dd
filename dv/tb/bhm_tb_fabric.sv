module bhm_tb_fabric
  import bhm_tb_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  longint                  i_cycle,

  input  logic [NSLICE-1:0]       i_osnp_valid,
  output logic [NSLICE-1:0]       o_osnp_ready,
  input  logic [NSLICE-1:0][1:0]  i_osnp_type,
  input  logic [NSLICE-1:0][41:0] i_osnp_addr,
  input  logic [NSLICE-1:0][15:0] i_osnp_tag,

  output logic [NSLICE-1:0]       o_cresp_valid,
  output logic [NSLICE-1:0][1:0]  o_cresp_resp,
  output logic [NSLICE-1:0][15:0] o_cresp_tag,

  output logic [NSLICE-1:0]       o_sdata_valid,
  output logic [NSLICE-1:0][15:0] o_sdata_tag,
  output logic [NSLICE-1:0][511:0] o_sdata_data,
  output logic [NSLICE-1:0][63:0] o_sdata_poison,

  output logic [NSLICE-1:0]       o_isnp_valid,
  input  logic [NSLICE-1:0]       i_isnp_ready,
  output logic [NSLICE-1:0]       o_isnp_type,
  output logic [NSLICE-1:0][41:0] o_isnp_addr,
  output logic [NSLICE-1:0][7:0]  o_isnp_tag,

  input  logic [NSLICE-1:0]       i_iresp_valid,
  input  logic [NSLICE-1:0]       i_iresp_resp,
  input  logic [NSLICE-1:0][7:0]  i_iresp_tag
);

  typedef struct {
    int         tag;
    int         kind;
    longint     line;
    int         resp;
    longint     due;
    bit [511:0] data;
    bit [63:0]  poison;
  } cresp_t;

  typedef struct {
    bit     inv;
    longint line;
    int     tag;
    longint t_req;
    longint t_valid;
  } isnp_t;

  // snoop round trip from the osnp handshake to the response
  int       snp_latency = 40;
  int       snp_jitter = 0;
  int       sdata_delay_max = 0;
  int       osnp_stall = 0;
  // one line answered late, for head-of-line stalls
  longint   slow_line = -1;
  int       slow_latency = 0;
  int       isnp_limit = 64;
  // the limit holds only under the default snoop latency and without memory backpressure
  bit       isnp_enforce = 1'b1;

  cresp_t   cq[NSLICE][$];
  cresp_t   dq[NSLICE][$];
  isnp_t    iq[NSLICE][$];
  isnp_t    outstanding[NSLICE][int];
  bit       answered[NSLICE][256];
  int       answer_resp[NSLICE][256];
  int       next_tag[NSLICE];
  int       answer_q[$][3];
  int       epoch;

  // figures
  longint   osnp_count[3];
  longint   cresp_count[3];
  longint   isnp_count;
  longint   isnp_late;
  longint   isnp_max;
  longint   isnp_released;
  longint   line_snoops[longint];

  // agent programs: 0 idle, 1 random over pool, 2 flag-after-data over the port streams
  int       agent_mode[NAGENT];
  int       agent_think = 20;
  int       store_pct = 30;
  int       evict_pct = 10;
  longint   pool[$];
  longint   stream[NPORT][$];
  longint   agent_ops[NAGENT];
  int       flag_reach = 160;
  bit       trace = $test$plusargs("trace");

  function automatic bit chance(int percent);
    return percent > 0 && ($urandom % 100) < percent;
  endfunction

  // queue an inbound snoop and wait for its answer; returns 0 if a reset intervened
  task automatic inbound(longint line, bit inv, output int resp, output bit ok);
    int s = m_slice_of(line);
    int my_epoch = epoch;
    isnp_t e;
    int tag = -1;
    ok = 1'b0;
    resp = 0;
    while (tag < 0) begin
      for (int i = 0; i < 256; i++) begin
        int t = (next_tag[s] + i) % 256;
        if (!outstanding[s].exists(t) && !answered[s][t]) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(posedge i_clk);
    end
    next_tag[s] = (tag + 1) % 256;
    e.inv = inv;
    e.line = line;
    e.tag = tag;
    e.t_req = i_cycle;
    e.t_valid = -1;
    outstanding[s][tag] = e;
    iq[s].push_back(e);
    while (!answered[s][tag]) begin
      @(posedge i_clk);
      if (epoch != my_epoch) return;
    end
    answered[s][tag] = 1'b0;
    resp = answer_resp[s][tag];
    ok = 1'b1;
  endtask

  task automatic agent_op(int agent, longint line, int op);
    int code;
    int resp;
    bit ok;
    int my_epoch = epoch;
    forever begin
      if (epoch != my_epoch || !i_rst_n) return;
      code = m_agent_access(agent, line, op);
      if (code == ACC_DONE) break;
      if (code == ACC_BUSY) begin
        repeat (2) @(posedge i_clk);
        continue;
      end
      inbound(line, code == ACC_NEED_INV, resp, ok);
      if (!ok) return;
    end
    agent_ops[agent]++;
  endtask

  // slice side
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_osnp_ready  <= '0;
      o_cresp_valid <= '0;
      o_sdata_valid <= '0;
      o_isnp_valid  <= '0;
      for (int s = 0; s < NSLICE; s++) begin
        cq[s].delete();
        dq[s].delete();
        iq[s].delete();
        outstanding[s].delete();
        for (int t = 0; t < 256; t++) answered[s][t] = 1'b0;
      end
      answer_q.delete();
      epoch++;
    end else begin
      for (int s = 0; s < NSLICE; s++) begin
        // outbound snoops are ordered ahead of inbound answers of the same cycle
        if (i_osnp_valid[s] && o_osnp_ready[s]) begin
          cresp_t c;
          longint poison;
          automatic int lat = snp_latency + (snp_jitter > 0 ? $urandom % snp_jitter : 0);
          if (i_osnp_type[s] == 2'd3)
            m_fail($sformatf("slice %0d outbound snoop with reserved type 3", s));
          if (longint'(i_osnp_addr[s]) == slow_line) lat = slow_latency;
          c.tag = int'(i_osnp_tag[s]);
          c.resp = m_osnp(s, int'(i_osnp_type[s]), longint'(i_osnp_addr[s]), c.data, poison);
          c.poison = poison;
          c.due = i_cycle + lat;
          osnp_count[i_osnp_type[s] % 3]++;
          cresp_count[c.resp]++;
          if (line_snoops.exists(longint'(i_osnp_addr[s]))) line_snoops[longint'(i_osnp_addr[s])]++;
          else line_snoops[longint'(i_osnp_addr[s])] = 1;
          cq[s].push_back(c);
          c.kind = int'(i_osnp_type[s]);
          c.line = longint'(i_osnp_addr[s]);
          if (trace)
            $display("%0d slice %0d osnp %0d line %h tag %h -> %0d due %0d", i_cycle, s,
                     i_osnp_type[s], i_osnp_addr[s], i_osnp_tag[s], c.resp, c.due);
        end
        if (o_isnp_valid[s] && i_isnp_ready[s]) begin
          if (trace)
            $display("%0d slice %0d isnp %s line %h tag %0d", i_cycle, s,
                     iq[s][0].inv ? "INVALIDATE" : "READ", iq[s][0].line, iq[s][0].tag);
          outstanding[s][iq[s][0].tag].t_valid = i_cycle;
          void'(iq[s].pop_front());
        end
        if (i_iresp_valid[s]) begin
          answer_q.push_back({s, int'(i_iresp_tag[s]), int'(i_iresp_resp[s])});
        end

        // responses, one per cycle and channel
        begin
          automatic int pick = -1;
          for (int i = 0; i < cq[s].size(); i++)
            if (cq[s][i].due <= i_cycle + 1 && (pick < 0 || cq[s][i].due < cq[s][pick].due)) pick = i;
          o_cresp_valid[s] <= pick >= 0;
          if (pick >= 0) begin
            automatic cresp_t c = cq[s][pick];
            o_cresp_resp[s] <= 2'(c.resp);
            o_cresp_tag[s]  <= 16'(c.tag);
            cq[s].delete(pick);
            if (c.kind != 0) m_own_answer(c.line, i_cycle + 1);
            if (c.resp == 2) begin
              c.due = i_cycle + 1 + (sdata_delay_max > 0 ? $urandom % (sdata_delay_max + 1) : 0);
              dq[s].push_back(c);
            end
          end
        end
        if (dq[s].size() > 0 && dq[s][0].due <= i_cycle + 1) begin
          o_sdata_valid[s]  <= 1'b1;
          o_sdata_tag[s]    <= 16'(dq[s][0].tag);
          o_sdata_data[s]   <= dq[s][0].data;
          o_sdata_poison[s] <= dq[s][0].poison;
          void'(dq[s].pop_front());
        end else begin
          o_sdata_valid[s] <= 1'b0;
        end
        if (iq[s].size() > 0) begin
          o_isnp_valid[s] <= 1'b1;
          o_isnp_type[s]  <= iq[s][0].inv;
          o_isnp_addr[s]  <= 42'(iq[s][0].line);
          o_isnp_tag[s]   <= 8'(iq[s][0].tag);
        end else begin
          o_isnp_valid[s] <= 1'b0;
        end
        o_osnp_ready[s] <= !chance(osnp_stall);
      end
    end
  end

  // inbound answers are taken after every handshake of their edge, so that a memory write of the
  // same edge is seen first
  always @(negedge i_clk) begin
    while (answer_q.size() > 0) begin
      automatic int s = answer_q[0][0];
      automatic int t = answer_q[0][1];
      automatic int resp = answer_q[0][2];
      void'(answer_q.pop_front());
      if (!outstanding[s].exists(t) || outstanding[s][t].t_valid < 0) begin
        m_fail($sformatf("slice %0d inbound answer with tag %0d that is not outstanding", s, t));
      end else begin
        automatic longint lat = i_cycle - 1 - outstanding[s][t].t_valid;
        isnp_count++;
        if (lat > isnp_max) isnp_max = lat;
        if (lat > isnp_limit) begin
          isnp_late++;
          $display("inbound snoop slice %0d tag %0d line %h answered %0d cycles after its handshake",
                   s, t, outstanding[s][t].line, lat);
        end
        if (resp != 0) isnp_released++;
        if (trace)
          $display("%0d slice %0d iresp %s tag %0d line %h after %0d", i_cycle - 1, s,
                   resp ? "RELEASED" : "MISS", t, outstanding[s][t].line, lat);
        m_isnp_answer(outstanding[s][t].line, resp);
        answered[s][t] = 1'b1;
        answer_resp[s][t] = resp;
        outstanding[s].delete(t);
      end
    end
  end

  // agents
  for (genvar a = 0; a < NAGENT; a++) begin : g_agent
    initial begin
      forever begin
        @(posedge i_clk);
        if (!i_rst_n || agent_mode[a] == 0) continue;
        repeat (1 + $urandom % (agent_think + 1)) @(posedge i_clk);
        if (!i_rst_n) continue;
        if (agent_mode[a] == 1 && pool.size() > 0) begin
          automatic longint line = pool[$urandom % pool.size()];
          automatic int r = $urandom % 100;
          automatic int op = r < store_pct ? OP_STORE : (r < store_pct + evict_pct ? OP_EVICT : OP_LOAD);
          agent_op(a, line, op);
        end else if (agent_mode[a] == 2) begin
          automatic int p = $urandom % NPORT;
          automatic int n = stream[p].size();
          if (n > 8) begin
            // a line in the port's stream near its completion front is the flag, the lines before
            // it are its data
            automatic int k = n - 1 - ($urandom % ((n - 4) < flag_reach ? (n - 4) : flag_reach));
            agent_op(a, stream[p][k], OP_LOAD);
            for (int d = 1; d <= 3; d++) agent_op(a, stream[p][k-d], OP_LOAD);
            if (chance(50)) for (int d = 0; d <= 3; d++) agent_op(a, stream[p][k-d], OP_EVICT);
          end
        end
      end
    end
  end

endmodule
