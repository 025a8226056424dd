BUILDS += ord
ord_TOP    := tb_ord
ord_SRCS   := rtl/bhm_pkg.sv rtl/bhm_ord_first.sv rtl/bhm_ord_pick.sv rtl/bhm_ord_select.sv rtl/bhm_ord.sv dv/unit/ord/tb_ord.sv
ord_CSRCS  :=
ord_VFLAGS :=

# the same bench at the port group's layout size
BUILDS += ord_reduced
ord_reduced_TOP    := $(ord_TOP)
ord_reduced_SRCS   := $(ord_SRCS)
ord_reduced_CSRCS  :=
ord_reduced_VFLAGS := +define+BHM_LAYOUT_REDUCED
