module bhm_own_cpl
  import bhm_pkg::*;
#(
    parameter  int DEPTH = WCPL_DEPTH,
    localparam int PTR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // write-back ordered at the home node, in issue order
    input logic              i_push,
    input logic [PORT_W-1:0] i_port,
    input seq_t              i_seq,

    // its memory response, in the same order
    input logic      i_bresp_valid,
    input axi_resp_e i_bresp,

    // completion head
    output logic  o_valid,
    output wcpl_t o_head,
    input  logic  i_pop,
    output logic  o_empty
);

  logic      [PORT_W-1:0] port_r   [DEPTH];
  seq_t                   seq_r    [DEPTH];
  axi_resp_e              resp_r   [DEPTH];
  logic      [   PTR_W:0] wr_ptr_r;
  logic      [   PTR_W:0] b_ptr_r;
  logic      [   PTR_W:0] rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      port_r[wr_ptr_r[PTR_W-1:0]] <= i_port;
      seq_r[wr_ptr_r[PTR_W-1:0]]  <= i_seq;
    end
    if (i_bresp_valid) begin
      resp_r[b_ptr_r[PTR_W-1:0]] <= i_bresp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      b_ptr_r  <= '0;
      rd_ptr_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + (PTR_W + 1)'(i_push);
      b_ptr_r  <= b_ptr_r + (PTR_W + 1)'(i_bresp_valid);
      rd_ptr_r <= rd_ptr_r + (PTR_W + 1)'(i_pop);
    end
  end

  assign o_valid     = b_ptr_r != rd_ptr_r;
  assign o_head.port = port_r[rd_ptr_r[PTR_W-1:0]];
  assign o_head.seq  = seq_r[rd_ptr_r[PTR_W-1:0]];
  assign o_head.resp = resp_r[rd_ptr_r[PTR_W-1:0]];
  assign o_empty     = wr_ptr_r == rd_ptr_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (wr_ptr_r - rd_ptr_r) < (PTR_W + 1)'(DEPTH))
  else $error("write completion queue overflow");
  a_b_after_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bresp_valid |-> b_ptr_r != wr_ptr_r)
  else $error("memory response without a write-back");
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("completion popped before its response");
`endif

endmodule
