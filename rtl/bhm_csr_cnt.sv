module bhm_csr_cnt
  import bhm_pkg::*;
#(
    localparam int NUM_CNT   = 41,
    localparam int CNT_IDX_W = $clog2(NUM_CNT),
    localparam int LO_W      = APB_DATA_W,
    localparam int HI_W      = CNT_W - APB_DATA_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // events
    input port_perf_t  [    NUM_PORTS-1:0] i_port_perf,
    input slice_perf_t [   NUM_SLICES-1:0] i_slice_perf,
    input logic        [NUM_ERR_CODES-1:0] i_err_count,
    input logic                            i_clear,

    // read port
    input  logic [CNT_IDX_W-1:0] i_rd_idx,
    output logic [     LO_W-1:0] o_rd_lo,
    output logic [     HI_W-1:0] o_rd_hi
);

  // counter indices
  localparam int CNT_PORT = 0;
  localparam int CNT_SNOOP = 4 * NUM_PORTS;
  localparam int CNT_CRESP = CNT_SNOOP + 3;
  localparam int CNT_INSNP = CNT_CRESP + 3;
  localparam int CNT_RELEASE = CNT_INSNP + 1;
  localparam int CNT_STALL = CNT_RELEASE + 1;
  localparam int CNT_REFETCH = CNT_STALL + 1;
  localparam int CNT_REPLAY = CNT_REFETCH + 1;
  localparam int CNT_TIMEOUT = CNT_REPLAY + 1;
  localparam int CNT_ERR = CNT_TIMEOUT + 1;
  localparam int INC_W = $clog2(NUM_SLICES + 1);

  logic [NUM_CNT-1:0][INC_W-1:0] inc_nxt;
  logic [NUM_CNT-1:0][INC_W-1:0] inc_r;
  logic [NUM_CNT-1:0][ LO_W-1:0] lo_r;
  logic [NUM_CNT-1:0][ HI_W-1:0] hi_r;
  logic [NUM_CNT-1:0]            carry_r;

  function automatic logic [INC_W-1:0] count_ones(logic [NUM_SLICES-1:0] pulses);
    logic [INC_W-1:0] sum;
    sum = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      sum += INC_W'(pulses[s]);
    end
    return sum;
  endfunction

  // event gather
  always_comb begin
    logic [NUM_SLICES-1:0] snoop_sr;
    logic [NUM_SLICES-1:0] snoop_sri;
    logic [NUM_SLICES-1:0] snoop_si;
    logic [NUM_SLICES-1:0] cresp_miss;
    logic [NUM_SLICES-1:0] cresp_clean;
    logic [NUM_SLICES-1:0] cresp_mod;
    logic [NUM_SLICES-1:0] insnp;
    logic [NUM_SLICES-1:0] release_done;
    logic [NUM_SLICES-1:0] stall;
    logic [NUM_SLICES-1:0] refetch;
    logic [NUM_SLICES-1:0] replay;
    logic [NUM_SLICES-1:0] timeout;

    inc_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      inc_nxt[CNT_PORT+4*p]   = INC_W'(i_port_perf[p].rd_line);
      inc_nxt[CNT_PORT+4*p+1] = INC_W'(i_port_perf[p].wr_line);
      inc_nxt[CNT_PORT+4*p+2] = INC_W'(i_port_perf[p].rd_burst);
      inc_nxt[CNT_PORT+4*p+3] = INC_W'(i_port_perf[p].wr_burst);
    end

    for (int s = 0; s < NUM_SLICES; s++) begin
      snoop_sr[s]     = i_slice_perf[s].snoop[SNP_SR];
      snoop_sri[s]    = i_slice_perf[s].snoop[SNP_SRI];
      snoop_si[s]     = i_slice_perf[s].snoop[SNP_SI];
      cresp_miss[s]   = i_slice_perf[s].cresp[CRESP_MISS];
      cresp_clean[s]  = i_slice_perf[s].cresp[CRESP_CLEAN];
      cresp_mod[s]    = i_slice_perf[s].cresp[CRESP_MODIFIED];
      insnp[s]        = i_slice_perf[s].insnp;
      release_done[s] = i_slice_perf[s].release_done;
      stall[s]        = i_slice_perf[s].stall;
      refetch[s]      = i_slice_perf[s].refetch;
      replay[s]       = i_slice_perf[s].replay;
      timeout[s]      = i_slice_perf[s].timeout;
    end
    inc_nxt[CNT_SNOOP]   = count_ones(snoop_sr);
    inc_nxt[CNT_SNOOP+1] = count_ones(snoop_sri);
    inc_nxt[CNT_SNOOP+2] = count_ones(snoop_si);
    inc_nxt[CNT_CRESP]   = count_ones(cresp_miss);
    inc_nxt[CNT_CRESP+1] = count_ones(cresp_clean);
    inc_nxt[CNT_CRESP+2] = count_ones(cresp_mod);
    inc_nxt[CNT_INSNP]   = count_ones(insnp);
    inc_nxt[CNT_RELEASE] = count_ones(release_done);
    inc_nxt[CNT_STALL]   = count_ones(stall);
    inc_nxt[CNT_REFETCH] = count_ones(refetch);
    inc_nxt[CNT_REPLAY]  = count_ones(replay);
    inc_nxt[CNT_TIMEOUT] = count_ones(timeout);

    // code 0 means no error and has no counter
    for (int c = 1; c < NUM_ERR_CODES; c++) begin
      inc_nxt[CNT_ERR+c-1] = INC_W'(i_err_count[c]);
    end
  end

  // the low word adds the increment, and its carry reaches the high word one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      inc_r   <= '0;
      lo_r    <= '0;
      hi_r    <= '0;
      carry_r <= '0;
    end else begin
      for (int i = 0; i < NUM_CNT; i++) begin
        inc_r[i] <= inc_nxt[i];
        {carry_r[i], lo_r[i]} <= {1'b0, lo_r[i]} + (LO_W + 1)'(inc_r[i]);
        hi_r[i] <= hi_r[i] + HI_W'(carry_r[i]);
      end
    end
  end

  // read port; a pending carry belongs to the high word already
  always_comb begin
    o_rd_lo = '0;
    o_rd_hi = '0;
    if (int'(i_rd_idx) < NUM_CNT) begin
      o_rd_lo = lo_r[i_rd_idx];
      o_rd_hi = hi_r[i_rd_idx] + HI_W'(carry_r[i_rd_idx]);
    end
  end

`ifndef SYNTHESIS
  // a carry is followed by at least 2^30 cycles without another one
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_check
    a_carry_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_r[i] |=> !carry_r[i])
    else $error("counter carry in two consecutive cycles");
  end
  a_err_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_err_count[ERR_NONE])
  else $error("error counter pulse for code 0");
`endif

endmodule
