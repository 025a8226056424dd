SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
JOBS      ?= $(shell nproc)
TESTS     ?= *

RTL_F     := rtl/bhm.f
RTL_SRCS  := $(shell sed -e 's/#.*//' $(RTL_F))

# shipped builds: the full block, and the reduced tracker counts used for layout
LINT_CONFIGS := full reduced
full_PARAMS    :=
reduced_PARAMS := -GRD_TRK=16 -GWR_TRK=8

SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-initial unique --x-assign unique --build-jobs 2

BUILDS :=
include $(sort $(wildcard dv/tb/build.mk dv/unit/*/build.mk))

.PHONY: ci lint elab test model clean $(addprefix lint-,$(LINT_CONFIGS)) $(addprefix sim-,$(BUILDS))

ci: lint test elab

lint: $(addprefix lint-,$(LINT_CONFIGS))

$(addprefix lint-,$(LINT_CONFIGS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module bhm_top $($*_PARAMS) rtl/bhm_lint.vlt -f $(RTL_F)
	$(SLANG) --quiet --top bhm_top $(subst -G,-G ,$($*_PARAMS)) -f $(RTL_F)

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --tests '$(TESTS)'

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

define SIM_RULE
sim-$(1): $(BUILD)/sim/$(1)/sim
$(BUILD)/sim/$(1)/sim: $$($(1)_SRCS) $$($(1)_CSRCS) $(wildcard dv/tb/build.mk dv/unit/*/build.mk)
	mkdir -p $(BUILD)/sim/$(1)
	$(VERILATOR) $(SIM_FLAGS) --top-module $$($(1)_TOP) -Mdir $(BUILD)/sim/$(1) -o sim \
	  $$($(1)_VFLAGS) $$($(1)_SRCS) $$($(1)_CSRCS) > $(BUILD)/sim/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/sim/$(1)/build.log; exit 1; }
endef
$(foreach b,$(BUILDS),$(eval $(call SIM_RULE,$(b))))

clean:
	rm -rf $(BUILD)
