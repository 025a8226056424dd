module bhm_snp_resq #(
    parameter  int WIDTH  = 12,
    parameter  int DEPTH  = 256,
    parameter  int PUSHES = 4,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [PUSHES-1:0]            i_push,
    input  logic [PUSHES-1:0][WIDTH-1:0] i_data,
    input  logic                         i_pop,
    output logic [ WIDTH-1:0]            o_data,
    output logic                         o_empty,
    output logic [ CNT_W-1:0]            o_count
);

  localparam int OFFSET_W = $clog2(PUSHES + 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [PUSHES-1:0][OFFSET_W-1:0] offset;
  logic [OFFSET_W-1:0] push_count;
  logic [WIDTH-1:0] first;

  // slot of each push, lower lanes first
  always_comb begin
    push_count = '0;
    for (int k = 0; k < PUSHES; k++) begin
      offset[k]  = push_count;
      push_count = push_count + OFFSET_W'(i_push[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PUSHES; k++) begin
      if (i_push[k]) mem_r[wr_ptr_r+PTR_W'(offset[k])] <= i_data[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push_count);
      if (i_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + CNT_W'(push_count) - CNT_W'(i_pop);
    end
  end

  // an empty queue shows the first push of the cycle at its head; it is written to the slot at
  // the read pointer all the same, and a pop steps over it
  always_comb begin
    first = '0;
    for (int k = PUSHES - 1; k >= 0; k--) begin
      if (i_push[k]) first = i_data[k];
    end
  end

  assign o_data  = (count_r == '0) ? first : mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0) && (i_push == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0)
  else $error("depth must be a power of two");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(push_count) - 32'(i_pop) <= DEPTH)
  else $error("result queue overflow");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty result queue");
`endif

endmodule
