FV_UNITS := fifo rr_arb ord_first win trk_quota credit rcredit own_isnp

fv_fifo_RTL      := rtl/bhm_fifo.sv
fv_rr_arb_RTL    := rtl/bhm_rr_arb.sv
fv_ord_first_RTL := rtl/bhm_ord_first.sv
fv_win_RTL       := rtl/bhm_pkg.sv rtl/bhm_win.sv
fv_trk_quota_RTL := rtl/bhm_pkg.sv rtl/bhm_trk_quota.sv
fv_credit_RTL    := rtl/bhm_pkg.sv rtl/bhm_port_pkg.sv rtl/bhm_fifo.sv rtl/bhm_port_w.sv
fv_rcredit_RTL   := rtl/bhm_pkg.sv rtl/bhm_port_pkg.sv rtl/bhm_fifo.sv rtl/bhm_win.sv rtl/bhm_port_ar.sv
fv_own_isnp_RTL  := rtl/bhm_pkg.sv rtl/bhm_trk_pkg.sv rtl/bhm_rr_arb.sv rtl/bhm_own_isnp.sv

fv_credit_WRAPPER  := bhm_credit_fv
fv_rcredit_WRAPPER := bhm_rcredit_fv

define FV_BUILD
BUILDS += fv_$(1)
fv_$(1)_TOP    := bhm_fv_tb
fv_$(1)_SRCS   := $$(fv_$(1)_RTL) dv/formal/$$(or $$(fv_$(1)_WRAPPER),bhm_$(1)_fv).sv dv/formal/bhm_fv_tb.sv
fv_$(1)_CSRCS  :=
fv_$(1)_VFLAGS := -DFV_WRAPPER=$$(or $$(fv_$(1)_WRAPPER),bhm_$(1)_fv)
endef
$(foreach u,$(FV_UNITS),$(eval $(call FV_BUILD,$(u))))
