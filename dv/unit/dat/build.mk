BUILDS += dat
dat_TOP    := tb_dat
dat_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_ord_first.sv rtl/bhm_ord_pick.sv rtl/bhm_ord_select.sv rtl/bhm_dat.sv dv/unit/dat/tb_dat.sv
dat_CSRCS  :=
dat_VFLAGS :=

# the same bench at the port group's layout size
BUILDS += dat_reduced
dat_reduced_TOP    := $(dat_TOP)
dat_reduced_SRCS   := $(dat_SRCS)
dat_reduced_CSRCS  :=
dat_reduced_VFLAGS := +define+BHM_LAYOUT_REDUCED
