SBY        ?= sby
FV_JOBS    ?= 6
FV_TIMEOUT ?= 600
FV_SEEDS   ?= 1 2 3
FV_CYCLES  ?= 200000

FV_UNITS := trk_quota rcredit ord_first own_isnp credit fifo rr_arb win

# one simulation build holds every wrapper
BUILDS      += fv
fv_TOP      := bhm_fv_tb
fv_SRCS     := rtl/bhm_pkg.sv rtl/bhm_port_pkg.sv rtl/bhm_trk_pkg.sv \
               rtl/bhm_fifo.sv rtl/bhm_rr_arb.sv rtl/bhm_ord_first.sv rtl/bhm_win.sv \
               rtl/bhm_trk_quota.sv rtl/bhm_port_w.sv rtl/bhm_port_ar.sv rtl/bhm_own_isnp.sv \
               $(filter-out dv/formal/bhm_fv_tb.sv,$(sort $(wildcard dv/formal/*_fv.sv))) \
               dv/formal/bhm_fv_tb.sv
fv_CSRCS    :=
fv_VFLAGS   :=

# one make target per sby task and per simulation seed, so that make -j runs them side by side.
# a failed check does not stop the others, and the summary decides the result. every task has
# its own folder, because tasks of one file that share a prefix also share a status database
FV_DIR     = $(BUILD)/formal
fv_tasks   = $(shell sed -n '/^\[tasks\]/,/^\[/s/^\([a-z][a-z0-9_]*\).*/\1/p' dv/formal/bhm_$(1).sby)
FV_PROOFS := $(foreach u,$(FV_UNITS),$(addprefix $(u).,$(call fv_tasks,$(u))))

define FV_PROOF
fv-proof-$(1).$(2):
	cd dv/formal && TMPDIR=/tmp timeout $$(FV_TIMEOUT) $$(SBY) -f -d $$(abspath $$(FV_DIR))/bhm_$(1)_$(2) \
	  bhm_$(1).sby $(2) > $$(abspath $$(FV_DIR))/bhm_$(1)_$(2).log 2>&1 || true
endef
$(foreach u,$(FV_UNITS),$(foreach t,$(call fv_tasks,$(u)),$(eval $(call FV_PROOF,$(u),$(t)))))

$(addprefix fv-sim-,$(FV_SEEDS)): fv-sim-%: sim-fv
	$(BUILD)/sim/fv/sim +verilator+seed+$* +verilator+rand+reset+2 +cycles=$(FV_CYCLES) \
	  > $(FV_DIR)/sim_$*.log 2>&1 || true

.PHONY: $(addprefix fv-proof-,$(FV_PROOFS)) $(addprefix fv-sim-,$(FV_SEEDS))
