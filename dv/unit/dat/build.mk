BUILDS += dat
dat_TOP    := tb_dat
dat_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_ord_first.sv rtl/bhm_ord_pick.sv rtl/bhm_ord_select.sv rtl/bhm_dat.sv dv/unit/dat/tb_dat.sv
dat_CSRCS  :=
dat_VFLAGS :=
