module bhm_trk_cam
  import bhm_pkg::*;
#(
    parameter int N = NUM_TRK,
    localparam int IDX_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // key write at allocation, clear at free
    input logic                   i_wr_valid,
    input logic       [IDX_W-1:0] i_wr_idx,
    input line_addr_t             i_wr_addr,
    input logic       [    N-1:0] i_clr,

    // request search port
    input  logic               i_req_valid,
    input  line_addr_t         i_req_addr,
    output logic       [N-1:0] o_req_match,

    // snoop search port
    input  logic               i_snp_valid,
    input  line_addr_t         i_snp_addr,
    output logic       [N-1:0] o_snp_match,

    // key read by index
    output line_addr_t [N-1:0] o_keys
);

  line_addr_t [N-1:0] key_r;
  logic       [N-1:0] key_valid_r;
  logic       [N-1:0] req_hit;
  logic       [N-1:0] snp_hit;

  // key storage
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      key_r[i_wr_idx] <= i_wr_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (i_wr_valid && i_wr_idx == IDX_W'(i)) begin
          key_valid_r[i] <= 1'b1;
        end else if (i_clr[i]) begin
          key_valid_r[i] <= 1'b0;
        end
      end
    end
  end

  // compare stage, reduced by the caller in the next stage
  always_comb begin
    for (int i = 0; i < N; i++) begin
      req_hit[i] = i_req_valid && key_valid_r[i] && key_r[i] == i_req_addr;
      snp_hit[i] = i_snp_valid && key_valid_r[i] && key_r[i] == i_snp_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_req_match <= '0;
      o_snp_match <= '0;
    end else begin
      o_req_match <= req_hit;
      o_snp_match <= snp_hit;
    end
  end

  assign o_keys = key_r;

`ifndef SYNTHESIS
  a_wr_clr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !i_clr[i_wr_idx])
  else $error("cam key written and cleared in one cycle");
`endif

endmodule
