module bhm_xbar_voq #(
    parameter  int N_IN   = 4,
    parameter  int N_OUT  = 4,
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 2,
    localparam int DEST_W = (N_OUT > 1) ? $clog2(N_OUT) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // sources
    input  logic [N_IN-1:0]             i_valid,
    output logic [N_IN-1:0]             o_ready,
    input  logic [N_IN-1:0][DEST_W-1:0] i_dest,
    input  logic [N_IN-1:0][ WIDTH-1:0] i_data,

    // destinations
    output logic [N_OUT-1:0]            o_valid,
    input  logic [N_OUT-1:0]            i_ready,
    output logic [N_OUT-1:0][WIDTH-1:0] o_data
);

  logic [N_OUT-1:0][N_IN-1:0] room_nxt;
  logic [ N_IN-1:0]           ready_r;

  // one route per destination, each with a queue per source, so an item for a busy destination
  // never holds back the items of its source for the others
  for (genvar d = 0; d < N_OUT; d++) begin : g_dst
    logic [N_IN-1:0] valid;

    for (genvar s = 0; s < N_IN; s++) begin : g_src
      assign valid[s] = i_valid[s] && ready_r[s] && (int'(i_dest[s]) == d);
    end

    // the per-queue ready is replaced by the source-wide one below
    /* verilator lint_off PINCONNECTEMPTY */
    bhm_xbar_route #(
        .N_IN      (N_IN),
        .N_OUT     (1),
        .WIDTH     (WIDTH),
        .SKID_DEPTH(DEPTH)
    ) u_route (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (valid),
        .o_ready   (),
        .o_room_nxt(room_nxt[d]),
        .i_dest    ('0),
        .i_data    (i_data),
        .o_valid   (o_valid[d]),
        .i_ready   (i_ready[d]),
        .o_data    (o_data[d])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // a source sends only while every one of its queues has room, so its ready is a register and
  // does not depend on the destination of the item on offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      for (int s = 0; s < N_IN; s++) begin
        ready_r[s] <= 1'b1;
        for (int d = 0; d < N_OUT; d++) begin
          if (!room_nxt[d][s]) ready_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_ready = ready_r;

`ifndef SYNTHESIS
  for (genvar s = 0; s < N_IN; s++) begin : g_check
    a_dest_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> int'(i_dest[s]) < N_OUT)
    else $error("destination out of range");
  end
`endif

endmodule
