module bhm_mem_ramq #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 256,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 4)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic             o_valid,
    output logic             o_valid_nxt,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  localparam int BUF_DEPTH = 2;
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  // ram body
  logic [    PTR_W-1:0] wr_ptr_r;
  logic [    PTR_W-1:0] rd_ptr_r;
  logic [    CNT_W-1:0] ram_count_r;
  logic                 inflight_r;
  logic                 ram_wr;
  logic                 ram_rd;
  logic [    WIDTH-1:0] ram_q;

  // show-ahead buffer
  logic                 buf_push;
  logic [    WIDTH-1:0] buf_data;
  logic                 buf_pop;
  logic                 buf_full;
  logic                 buf_empty;
  logic [    WIDTH-1:0] buf_head;
  logic [BUF_CNT_W-1:0] buf_count;
  logic [  BUF_CNT_W:0] buf_after;
  logic                 bypass;

  // head always from the buffer, so the output is a flop
  assign o_valid = !buf_empty;
  assign o_data = buf_head;
  assign buf_pop = i_pop;

  assign bypass = i_push && (ram_count_r == '0) && !inflight_r
                  && ((BUF_CNT_W + 1)'(buf_count) - (BUF_CNT_W + 1)'(buf_pop) < (BUF_CNT_W + 1)'(BUF_DEPTH));
  assign ram_wr = i_push && !bypass;

  // entries the buffer holds after this cycle, counting the read that lands now
  assign buf_after = (BUF_CNT_W + 1)'(buf_count) - (BUF_CNT_W + 1)'(buf_pop)
                     + (BUF_CNT_W + 1)'(inflight_r);
  assign ram_rd = (ram_count_r != '0) && (buf_after < (BUF_CNT_W + 1)'(BUF_DEPTH));

  assign buf_push = inflight_r || bypass;
  assign buf_data = inflight_r ? ram_q : i_data;

  assign o_full = (ram_count_r == CNT_W'(DEPTH));
  assign o_count = ram_count_r + CNT_W'(inflight_r) + CNT_W'(buf_count);
  assign o_valid_nxt = (buf_after != '0) || bypass;

  bhm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (ram_rd),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_q)
  );

  bhm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (buf_push),
      .i_data (buf_data),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_data (buf_head),
      .o_empty(buf_empty),
      .o_count(buf_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      inflight_r  <= 1'b0;
    end else begin
      if (ram_wr) wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (ram_rd) rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      ram_count_r <= ram_count_r + CNT_W'(ram_wr) - CNT_W'(ram_rd);
      inflight_r  <= ram_rd;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push into a full queue");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pop from an empty queue");
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_push |-> !buf_full || buf_pop)
  else $error("show-ahead buffer overrun");
  a_valid_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_valid == $past(
      o_valid_nxt
  ))
  else $error("valid prediction wrong");
`endif

endmodule
