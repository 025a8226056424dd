BUILDS += xbar
xbar_TOP    := tb_xbar
xbar_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_rr_arb.sv rtl/bhm_xbar_route.sv rtl/bhm_xbar.sv \
               dv/unit/xbar/tb_xbar.sv
xbar_CSRCS  :=
xbar_VFLAGS :=
