module bhm_xbar_route #(
    parameter  int N_IN       = 4,
    parameter  int N_OUT      = 4,
    parameter  int WIDTH      = 8,
    parameter  int SKID_DEPTH = 2,
    localparam int DEST_W     = (N_OUT > 1) ? $clog2(N_OUT) : 1,
    localparam int IN_W       = (N_IN > 1) ? $clog2(N_IN) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // sources
    input  logic [N_IN-1:0]             i_valid,
    output logic [N_IN-1:0]             o_ready,
    output logic [N_IN-1:0]             o_room_nxt,
    input  logic [N_IN-1:0][DEST_W-1:0] i_dest,
    input  logic [N_IN-1:0][ WIDTH-1:0] i_data,

    // destinations
    output logic [N_OUT-1:0]            o_valid,
    input  logic [N_OUT-1:0]            i_ready,
    output logic [N_OUT-1:0][WIDTH-1:0] o_data
);

  localparam int ENTRY_W = DEST_W + WIDTH;
  localparam int COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef struct packed {
    logic [DEST_W-1:0] dest;
    logic [WIDTH-1:0]  data;
  } entry_t;

  // source side
  logic   [ N_IN-1:0]              src_full;
  logic   [ N_IN-1:0]              src_empty;
  logic   [ N_IN-1:0]              src_taken;
  logic   [ N_IN-1:0]              src_push;
  logic   [ N_IN-1:0]              src_pop;
  entry_t [ N_IN-1:0]              src_head;
  entry_t [ N_IN-1:0]              src_in;
  logic   [ N_IN-1:0]              cand_valid;
  entry_t [ N_IN-1:0]              cand;
  logic   [ N_IN-1:0][COUNT_W-1:0] src_count;
  logic   [ N_IN-1:0][COUNT_W-1:0] src_count_nxt;
  logic   [ N_IN-1:0]              src_ready_r;

  // destination side
  logic   [N_OUT-1:0][   N_IN-1:0] request;
  logic   [N_OUT-1:0][   N_IN-1:0] grant;
  logic   [N_OUT-1:0][   IN_W-1:0] grant_idx;
  logic   [N_OUT-1:0]              grant_valid;
  logic   [N_OUT-1:0]              load;
  logic   [N_OUT-1:0]              out_valid_r;
  logic   [N_OUT-1:0][  WIDTH-1:0] out_data_r;

  // source skid buffers; an arriving item skips an empty buffer when its destination takes it
  for (genvar s = 0; s < N_IN; s++) begin : g_src
    assign src_in[s].dest = i_dest[s];
    assign src_in[s].data = i_data[s];

    assign cand_valid[s]  = !src_empty[s] || (i_valid[s] && o_ready[s]);
    assign cand[s]        = src_empty[s] ? src_in[s] : src_head[s];

    always_comb begin
      src_taken[s] = 1'b0;
      for (int d = 0; d < N_OUT; d++) begin
        src_taken[s] |= grant[d][s] && load[d];
      end
    end

    assign src_pop[s]  = src_taken[s] && !src_empty[s];
    assign src_push[s] = i_valid[s] && o_ready[s] && !(src_taken[s] && src_empty[s]);

    bhm_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (src_push[s]),
        .i_data (src_in[s]),
        .o_full (src_full[s]),
        .i_pop  (src_pop[s]),
        .o_data (src_head[s]),
        .o_empty(src_empty[s]),
        .o_count(src_count[s])
    );

    // ready is a register, loaded from the count of the next cycle
    assign src_count_nxt[s] = src_count[s] + COUNT_W'(src_push[s]) - COUNT_W'(src_pop[s]);
    assign o_room_nxt[s] = (src_count_nxt[s] != COUNT_W'(SKID_DEPTH));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        src_ready_r[s] <= 1'b0;
      end else begin
        src_ready_r[s] <= o_room_nxt[s];
      end
    end

    assign o_ready[s] = src_ready_r[s];
  end

  // destination arbitration
  for (genvar d = 0; d < N_OUT; d++) begin : g_dst
    always_comb begin
      for (int s = 0; s < N_IN; s++) begin
        request[d][s] = cand_valid[s] && (int'(cand[s].dest) == d);
      end
    end

    assign load[d] = !out_valid_r[d] || i_ready[d];

    bhm_rr_arb #(
        .N(N_IN)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (request[d]),
        .i_advance  (load[d]),
        .o_grant    (grant[d]),
        .o_grant_idx(grant_idx[d]),
        .o_valid    (grant_valid[d])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r[d] <= 1'b0;
      end else if (load[d]) begin
        out_valid_r[d] <= grant_valid[d];
      end
    end

    always_ff @(posedge i_clk) begin
      if (load[d] && grant_valid[d]) begin
        out_data_r[d] <= cand[grant_idx[d]].data;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  for (genvar s = 0; s < N_IN; s++) begin : g_src_check
    a_dest_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[s] |-> int'(i_dest[s]) < N_OUT)
    else $error("destination out of range");
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(src_count[s]) <= SKID_DEPTH)
    else $error("skid count out of range");
    a_ready_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready[s] |-> !src_full[s])
    else $error("ready with a full skid buffer");
    a_taken_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) src_taken[s] |-> cand_valid[s])
    else $error("grant to a source with nothing to send");
  end

  for (genvar d = 0; d < N_OUT; d++) begin : g_dst_check
    a_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid[d] && !i_ready[d] |=> o_valid[d] && $stable(
        o_data[d]
    ))
    else $error("destination output changed while stalled");
  end
`endif

endmodule
