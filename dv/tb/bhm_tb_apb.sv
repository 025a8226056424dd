module bhm_tb_apb (
  input  logic        i_clk,
  input  logic        i_rst_n,

  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [11:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  int timeout = 1000;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  task automatic access(bit write, int addr, int wdata, output int rdata, output bit err);
    int n = 0;
    @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= 12'(addr);
    o_pwdata  <= wdata;
    o_pstrb   <= 4'hf;
    @(posedge i_clk);
    o_penable <= 1'b1;
    do begin
      @(posedge i_clk);
      n++;
      if (n > timeout) begin
        $display("TEST FAILED: APB access to %h got no PREADY in %0d cycles", addr, timeout);
        $fatal(1);
      end
    end while (!i_pready);
    rdata = i_prdata;
    if ($test$plusargs("apb_trace")) $display("apb %s %h wdata %h rdata %h err %0d", write ? "wr" : "rd", addr, wdata, i_prdata, i_pslverr);
    err = i_pslverr;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
  endtask

  task automatic write(int addr, int data, output bit err);
    int unused;
    access(1'b1, addr, data, unused, err);
  endtask

  task automatic read(int addr, output int data, output bit err);
    access(1'b0, addr, 0, data, err);
  endtask

endmodule
