module bhm_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef BHM_ASAP7_MACROS
  // arrays up to 4,096 bits stay flops
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flop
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
  end else begin : g_macro
`ifdef BHM_ASAP7_MACROS
    // tile geometry: the smallest register file that holds DEPTH, else rows of 128
    localparam int TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
    localparam int TILE_AW = $clog2(TILE_DEPTH);
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * TILE_WIDTH;

    // the last row of a deep array fits a 64-entry tile when it holds 64 entries or fewer
    localparam int LAST_DEPTH = DEPTH - (ROWS - 1) * TILE_DEPTH;
    localparam bit LAST_SHORT = (TILE_DEPTH == 128) && (LAST_DEPTH <= 64);

    logic [PAD_W-1:0] wr_data_pad;
    logic [ROWS-1:0][PAD_W-1:0] row_data;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;

    assign wr_data_pad = PAD_W'(i_wr_data);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      assign wr_row = ROW_W'(i_wr_addr >> TILE_AW);
      assign rd_row = ROW_W'(i_rd_addr >> TILE_AW);

      // row select follows the read enable, so the output holds like the macro's
      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = WIDTH'(row_data[rd_row_r]);
    end else begin : g_row
      assign wr_row = '0;
      assign rd_row = '0;
      assign o_rd_data = WIDTH'(row_data[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_r
      logic wen;
      logic ren;

      assign wen = i_wr_en && (wr_row == ROW_W'(r));
      assign ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_c
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_rf (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (5'(i_rd_addr)),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (wen),
              .waddr_in (5'(i_wr_addr)),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64 || (r == ROWS - 1 && LAST_SHORT)) begin : g_64x64
          fakeregfile_64x64 u_rf (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (6'(i_rd_addr)),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (wen),
              .waddr_in (6'(i_wr_addr)),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_rf (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (7'(i_rd_addr)),
              .rdata_out(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (wen),
              .waddr_in (7'(i_wr_addr)),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
`endif
  end

`ifndef SYNTHESIS
  a_wr_addr :
  assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("ram write address out of range");
  a_rd_addr :
  assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("ram read address out of range");
`endif

endmodule
