`ifndef BHM_TB_DUT
`define BHM_TB_DUT bhm_top
`endif

module bhm_tb
  import bhm_pkg::*;
  import bhm_tb_pkg::*;
#(
  parameter int RD_TRK = NUM_RD_TRK,
  parameter int WR_TRK = NUM_WR_TRK
);

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  string  test_name;
  longint max_cycles = 200000;
  // completion bound of the specification at the reset timeout of 512 cycles
  longint req_limit = 2512;
  bit     failed = 1'b0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  always @(negedge clk) m_set_time(cycle);

  // root ports
  logic [NUM_PORTS-1:0]                  s_awvalid, s_awready, s_awlock;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]      s_awaddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]   s_awlen;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]  s_awsize;
  logic [NUM_PORTS-1:0][1:0]             s_awburst;
  logic [NUM_PORTS-1:0][AXUSER_W-1:0]    s_awuser;
  logic [NUM_PORTS-1:0]                  s_wvalid, s_wready, s_wlast;
  logic [NUM_PORTS-1:0][DATA_W-1:0]      s_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0]      s_wstrb;
  logic [NUM_PORTS-1:0]                  s_bvalid, s_bready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_bid;
  logic [NUM_PORTS-1:0][1:0]             s_bresp;
  logic [NUM_PORTS-1:0]                  s_arvalid, s_arready, s_arlock;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]      s_araddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]   s_arlen;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]  s_arsize;
  logic [NUM_PORTS-1:0][1:0]             s_arburst;
  logic [NUM_PORTS-1:0][AXUSER_W-1:0]    s_aruser;
  logic [NUM_PORTS-1:0]                  s_rvalid, s_rready, s_rlast;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0]      s_rdata;
  logic [NUM_PORTS-1:0][1:0]             s_rresp;
  logic [NUM_PORTS-1:0][RUSER_W-1:0]     s_ruser;

  // fabric
  logic [NUM_SLICES-1:0]                  osnp_valid, osnp_ready;
  logic [NUM_SLICES-1:0][1:0]             osnp_type;
  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] osnp_addr;
  logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   osnp_tag;
  logic [NUM_SLICES-1:0]                  cresp_valid;
  logic [NUM_SLICES-1:0][1:0]             cresp_resp;
  logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   cresp_tag;
  logic [NUM_SLICES-1:0]                  sdata_valid;
  logic [NUM_SLICES-1:0][SNP_TAG_W-1:0]   sdata_tag;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      sdata_data;
  logic [NUM_SLICES-1:0][STRB_W-1:0]      sdata_poison;
  logic [NUM_SLICES-1:0]                  isnp_valid, isnp_ready, isnp_type;
  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] isnp_addr;
  logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]   isnp_tag;
  logic [NUM_SLICES-1:0]                  iresp_valid, iresp_resp;
  logic [NUM_SLICES-1:0][FAB_TAG_W-1:0]   iresp_tag;

  // memory
  logic [NUM_SLICES-1:0]                  m_awvalid, m_awready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_awid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0]      m_awaddr;
  logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   m_awlen;
  logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  m_awsize;
  logic [NUM_SLICES-1:0][1:0]             m_awburst;
  logic [NUM_SLICES-1:0]                  m_wvalid, m_wready, m_wlast;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      m_wdata;
  logic [NUM_SLICES-1:0][STRB_W-1:0]      m_wstrb, m_wuser;
  logic [NUM_SLICES-1:0]                  m_bvalid, m_bready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_bid;
  logic [NUM_SLICES-1:0][1:0]             m_bresp;
  logic [NUM_SLICES-1:0]                  m_arvalid, m_arready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_arid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0]      m_araddr;
  logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   m_arlen;
  logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  m_arsize;
  logic [NUM_SLICES-1:0][1:0]             m_arburst;
  logic [NUM_SLICES-1:0]                  m_rvalid, m_rready, m_rlast;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_rid;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      m_rdata;
  logic [NUM_SLICES-1:0][1:0]             m_rresp;
  logic [NUM_SLICES-1:0][STRB_W-1:0]      m_ruser;

  // registers
  logic                                   psel, penable, pwrite, pready, pslverr;
  logic [APB_ADDR_W-1:0]                  paddr;
  logic [APB_DATA_W-1:0]                  pwdata, prdata;
  logic [APB_DATA_W/8-1:0]                pstrb;
  logic [2:0]                             pprot;
  logic                                   irq_nonfatal, irq_fatal;

  `BHM_TB_DUT #(
    .RD_TRK(RD_TRK),
    .WR_TRK(WR_TRK)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_s_awvalid    (s_awvalid),
    .o_s_awready    (s_awready),
    .i_s_awid       (s_awid),
    .i_s_awaddr     (s_awaddr),
    .i_s_awlen      (s_awlen),
    .i_s_awsize     (s_awsize),
    .i_s_awburst    (s_awburst),
    .i_s_awlock     (s_awlock),
    .i_s_awuser     (s_awuser),
    .i_s_wvalid     (s_wvalid),
    .o_s_wready     (s_wready),
    .i_s_wdata      (s_wdata),
    .i_s_wstrb      (s_wstrb),
    .i_s_wlast      (s_wlast),
    .o_s_bvalid     (s_bvalid),
    .i_s_bready     (s_bready),
    .o_s_bid        (s_bid),
    .o_s_bresp      (s_bresp),
    .i_s_arvalid    (s_arvalid),
    .o_s_arready    (s_arready),
    .i_s_arid       (s_arid),
    .i_s_araddr     (s_araddr),
    .i_s_arlen      (s_arlen),
    .i_s_arsize     (s_arsize),
    .i_s_arburst    (s_arburst),
    .i_s_arlock     (s_arlock),
    .i_s_aruser     (s_aruser),
    .o_s_rvalid     (s_rvalid),
    .i_s_rready     (s_rready),
    .o_s_rid        (s_rid),
    .o_s_rdata      (s_rdata),
    .o_s_rresp      (s_rresp),
    .o_s_rlast      (s_rlast),
    .o_s_ruser      (s_ruser),
    .o_osnp_valid   (osnp_valid),
    .i_osnp_ready   (osnp_ready),
    .o_osnp_type    (osnp_type),
    .o_osnp_addr    (osnp_addr),
    .o_osnp_tag     (osnp_tag),
    .i_cresp_valid  (cresp_valid),
    .i_cresp_resp   (cresp_resp),
    .i_cresp_tag    (cresp_tag),
    .i_sdata_valid  (sdata_valid),
    .i_sdata_tag    (sdata_tag),
    .i_sdata_data   (sdata_data),
    .i_sdata_poison (sdata_poison),
    .i_isnp_valid   (isnp_valid),
    .o_isnp_ready   (isnp_ready),
    .i_isnp_type    (isnp_type),
    .i_isnp_addr    (isnp_addr),
    .i_isnp_tag     (isnp_tag),
    .o_iresp_valid  (iresp_valid),
    .o_iresp_resp   (iresp_resp),
    .o_iresp_tag    (iresp_tag),
    .o_m_awvalid    (m_awvalid),
    .i_m_awready    (m_awready),
    .o_m_awid       (m_awid),
    .o_m_awaddr     (m_awaddr),
    .o_m_awlen      (m_awlen),
    .o_m_awsize     (m_awsize),
    .o_m_awburst    (m_awburst),
    .o_m_wvalid     (m_wvalid),
    .i_m_wready     (m_wready),
    .o_m_wdata      (m_wdata),
    .o_m_wstrb      (m_wstrb),
    .o_m_wlast      (m_wlast),
    .o_m_wuser      (m_wuser),
    .i_m_bvalid     (m_bvalid),
    .o_m_bready     (m_bready),
    .i_m_bid        (m_bid),
    .i_m_bresp      (m_bresp),
    .o_m_arvalid    (m_arvalid),
    .i_m_arready    (m_arready),
    .o_m_arid       (m_arid),
    .o_m_araddr     (m_araddr),
    .o_m_arlen      (m_arlen),
    .o_m_arsize     (m_arsize),
    .o_m_arburst    (m_arburst),
    .i_m_rvalid     (m_rvalid),
    .o_m_rready     (m_rready),
    .i_m_rid        (m_rid),
    .i_m_rdata      (m_rdata),
    .i_m_rresp      (m_rresp),
    .i_m_rlast      (m_rlast),
    .i_m_ruser      (m_ruser),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (pprot),
    .o_pready       (pready),
    .o_prdata       (prdata),
    .o_pslverr      (pslverr),
    .o_irq_nonfatal (irq_nonfatal),
    .o_irq_fatal    (irq_fatal)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bhm_tb_axi_master #(
      .PORT(p)
    ) u_master (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cycle   (cycle),
      .o_awvalid (s_awvalid[p]),
      .i_awready (s_awready[p]),
      .o_awid    (s_awid[p]),
      .o_awaddr  (s_awaddr[p]),
      .o_awlen   (s_awlen[p]),
      .o_awsize  (s_awsize[p]),
      .o_awburst (s_awburst[p]),
      .o_awlock  (s_awlock[p]),
      .o_awuser  (s_awuser[p]),
      .o_wvalid  (s_wvalid[p]),
      .i_wready  (s_wready[p]),
      .o_wdata   (s_wdata[p]),
      .o_wstrb   (s_wstrb[p]),
      .o_wlast   (s_wlast[p]),
      .i_bvalid  (s_bvalid[p]),
      .o_bready  (s_bready[p]),
      .i_bid     (s_bid[p]),
      .i_bresp   (s_bresp[p]),
      .o_arvalid (s_arvalid[p]),
      .i_arready (s_arready[p]),
      .o_arid    (s_arid[p]),
      .o_araddr  (s_araddr[p]),
      .o_arlen   (s_arlen[p]),
      .o_arsize  (s_arsize[p]),
      .o_arburst (s_arburst[p]),
      .o_arlock  (s_arlock[p]),
      .o_aruser  (s_aruser[p]),
      .i_rvalid  (s_rvalid[p]),
      .o_rready  (s_rready[p]),
      .i_rid     (s_rid[p]),
      .i_rdata   (s_rdata[p]),
      .i_rresp   (s_rresp[p]),
      .i_rlast   (s_rlast[p]),
      .i_ruser   (s_ruser[p])
    );
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    bhm_tb_mem #(
      .SLICE(s)
    ) u_mem (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cycle   (cycle),
      .i_awvalid (m_awvalid[s]),
      .o_awready (m_awready[s]),
      .i_awid    (m_awid[s]),
      .i_awaddr  (m_awaddr[s]),
      .i_awlen   (m_awlen[s]),
      .i_awsize  (m_awsize[s]),
      .i_awburst (m_awburst[s]),
      .i_wvalid  (m_wvalid[s]),
      .o_wready  (m_wready[s]),
      .i_wdata   (m_wdata[s]),
      .i_wstrb   (m_wstrb[s]),
      .i_wlast   (m_wlast[s]),
      .i_wuser   (m_wuser[s]),
      .o_bvalid  (m_bvalid[s]),
      .i_bready  (m_bready[s]),
      .o_bid     (m_bid[s]),
      .o_bresp   (m_bresp[s]),
      .i_arvalid (m_arvalid[s]),
      .o_arready (m_arready[s]),
      .i_arid    (m_arid[s]),
      .i_araddr  (m_araddr[s]),
      .i_arlen   (m_arlen[s]),
      .i_arsize  (m_arsize[s]),
      .i_arburst (m_arburst[s]),
      .o_rvalid  (m_rvalid[s]),
      .i_rready  (m_rready[s]),
      .o_rid     (m_rid[s]),
      .o_rdata   (m_rdata[s]),
      .o_rresp   (m_rresp[s]),
      .o_rlast   (m_rlast[s]),
      .o_ruser   (m_ruser[s])
    );
  end

  bhm_tb_fabric u_fabric (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cycle        (cycle),
    .i_osnp_valid   (osnp_valid),
    .o_osnp_ready   (osnp_ready),
    .i_osnp_type    (osnp_type),
    .i_osnp_addr    (osnp_addr),
    .i_osnp_tag     (osnp_tag),
    .o_cresp_valid  (cresp_valid),
    .o_cresp_resp   (cresp_resp),
    .o_cresp_tag    (cresp_tag),
    .o_sdata_valid  (sdata_valid),
    .o_sdata_tag    (sdata_tag),
    .o_sdata_data   (sdata_data),
    .o_sdata_poison (sdata_poison),
    .o_isnp_valid   (isnp_valid),
    .i_isnp_ready   (isnp_ready),
    .o_isnp_type    (isnp_type),
    .o_isnp_addr    (isnp_addr),
    .o_isnp_tag     (isnp_tag),
    .i_iresp_valid  (iresp_valid),
    .i_iresp_resp   (iresp_resp),
    .i_iresp_tag    (iresp_tag),
    .i_mem_aw       (m_awvalid & m_awready),
    .i_mem_awaddr   (m_awaddr),
    .i_mem_w        (m_wvalid & m_wready),
    .i_mem_wait     (m_awvalid & ~m_awready | m_wvalid & ~m_wready),
    .i_mem_ar       (m_arvalid & m_arready),
    .i_mem_arid     (m_arid),
    .i_mem_araddr   (m_araddr),
    .i_mem_r        (m_rvalid & m_rready),
    .i_mem_rid      (m_rid)
  );

  bhm_tb_apb u_apb (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  `include "bhm_tb_tests.svh"

endmodule
