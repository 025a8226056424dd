BUILDS += ord
ord_TOP    := tb_ord
ord_SRCS   := rtl/bhm_pkg.sv rtl/bhm_ord_first.sv rtl/bhm_ord_pick.sv rtl/bhm_ord_select.sv rtl/bhm_ord.sv dv/unit/ord/tb_ord.sv
ord_CSRCS  :=
ord_VFLAGS :=
