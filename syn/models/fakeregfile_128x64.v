// simulation model of the platform register file: one registered read port that holds its
// output while ren_in is low, one masked write port; a read of the entry written in the same
// cycle returns the old contents, and an unknown enable or address spoils what it could touch
module fakeregfile_128x64 (
  input              rclk,
  input              wclk,
  input              ren_in,
  input  [6:0]       raddr_in,
  output reg [63:0]   rdata_out,
  input              wen_in,
  input  [6:0]       waddr_in,
  input  [63:0]   wdata_in,
  input  [63:0]   wmask_in
);

  reg [63:0] mem [0:127];
  integer i;

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (^raddr_in === 1'bx) rdata_out <= {64{1'bx}};
      else rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < 128; i = i + 1) mem[i] <= {64{1'bx}};
    end
  end

endmodule
