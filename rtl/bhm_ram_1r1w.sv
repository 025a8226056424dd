module bhm_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  // behavioural model: registered read, a read of the address written in the same cycle
  // returns the old contents
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end

`ifndef SYNTHESIS
  a_wr_addr : assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("ram write address out of range");
  a_rd_addr : assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("ram read address out of range");
`endif

endmodule
