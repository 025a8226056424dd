module bhm_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             empty_r;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign count_nxt = count_r + CNT_W'(i_push) - CNT_W'(i_pop);

  // the empty flag is a register of its own, so that a valid taken from it leaves on a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      empty_r  <= 1'b1;
    end else begin
      if (i_push) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (i_pop) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r <= count_nxt;
      empty_r <= (count_nxt == '0);
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = empty_r;
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("push into a full fifo");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty fifo");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH))
  else $error("fifo count out of range");
  a_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty_r == (count_r == '0))
  else $error("empty flag differs from the count");
`endif

endmodule
