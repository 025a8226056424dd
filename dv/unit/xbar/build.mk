BUILDS += xbar
xbar_TOP    := tb_xbar
xbar_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_rr_arb.sv rtl/bhm_xbar_route.sv rtl/bhm_xbar_voq.sv rtl/bhm_xbar.sv \
               dv/unit/xbar/tb_xbar.sv
xbar_CSRCS  :=
xbar_VFLAGS :=

# the same bench on the layout build of the RAM wrapper: every array over 4,096 bits is built from
# the register file tiles, run on their simulation models
BUILDS += xbar_tiles
xbar_tiles_TOP    := tb_xbar
xbar_tiles_SRCS   := $(xbar_SRCS) $(wildcard syn/models/fakeregfile_*.v)
xbar_tiles_CSRCS  :=
xbar_tiles_VFLAGS := +define+BHM_ASAP7_MACROS

# the same bench at the layout size of the crossbar, one port and two slices
BUILDS += xbar_reduced
xbar_reduced_TOP    := tb_xbar
xbar_reduced_SRCS   := $(xbar_SRCS)
xbar_reduced_CSRCS  :=
xbar_reduced_VFLAGS := -GPORTS=1 -GSLICES=2
