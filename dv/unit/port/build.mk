BUILDS += port
port_TOP    := tb_port
port_SRCS   := rtl/bhm_pkg.sv rtl/bhm_port_pkg.sv rtl/bhm_fifo.sv rtl/bhm_rr_arb.sv rtl/bhm_win.sv \
               rtl/bhm_port_aw.sv rtl/bhm_port_w.sv rtl/bhm_port_b.sv rtl/bhm_port_ar.sv \
               rtl/bhm_port_r.sv rtl/bhm_port.sv dv/unit/port/tb_port.sv
port_CSRCS  :=
port_VFLAGS :=

# the same bench at the port group's layout size
BUILDS += port_reduced
port_reduced_TOP    := $(port_TOP)
port_reduced_SRCS   := $(port_SRCS)
port_reduced_CSRCS  :=
port_reduced_VFLAGS := +define+BHM_LAYOUT_REDUCED
