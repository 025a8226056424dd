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

# Verilation and the C++ build run as two steps, so that a file holding one function that
# --output-split cannot divide is compiled like Verilator's run-once code, without optimization.
# The top testbench's test sequence is such a function: its tests reach into the testbench
# hierarchy, so Verilator inlines them into one coroutine, which takes about 20 minutes at -Os and
# under two without optimization
SIM_FLAGS   := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-initial unique --x-assign unique
LARGE_BYTES := 8000000

# a build without its own _JOBS is grouped into two C++ files and compiled by two jobs, as with
# Verilator's --build-jobs 2. SIM_OPT=-O0 builds the models without C++ optimization, which is much
# quicker to build and slower to run
SIM_OPT ?=

# line and user coverage for make coverage, in its own build folder
COVERAGE ?=
ifneq ($(COVERAGE),)
SIM_FLAGS += --coverage-line --coverage-user
endif

BUILDS :=
include $(sort $(wildcard dv/tb/build.mk dv/unit/*/build.mk dv/formal/build.mk))

.PHONY: ci lint elab test model formal coverage regress clean $(addprefix lint-,$(LINT_CONFIGS)) $(addprefix sim-,$(BUILDS))

ci: lint test elab formal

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

# every test with line and user coverage in its own build folder, then the merged report
COV_BUILD ?= $(BUILD)/cov

coverage:
	status=0; \
	$(PYTHON) dv/run_tests.py --build $(COV_BUILD) --jobs $(JOBS) --tests '$(TESTS)' --coverage || status=$$?; \
	$(PYTHON) dv/coverage_report.py --build $(COV_BUILD) && exit $$status

# the random top-level tests at ten times their length over SEEDS seeds, outside CI. COVERAGE=1
# runs them in the coverage build folder and keeps a data file per run
SEEDS ?= 20

regress:
	$(PYTHON) dv/run_tests.py --build $(if $(COVERAGE),$(COV_BUILD),$(BUILD)) --jobs $(JOBS) \
	  --tests '$(TESTS)' --regress --seeds $(SEEDS) $(if $(COVERAGE),--coverage)

# proofs of dv/formal/*.sby, and the same properties under random stimulus in Verilator, FV_JOBS
# checks at a time
formal:
	rm -rf $(FV_DIR)
	mkdir -p $(FV_DIR)
	$(MAKE) --no-print-directory -k -j$(FV_JOBS) \
	  $(addprefix fv-sim-,$(FV_SEEDS)) $(addprefix fv-proof-,$(FV_PROOFS)) || true
	dv/formal/run.sh $(FV_DIR) '$(FV_PROOFS)' '$(FV_SEEDS)'

define SIM_RULE
sim-$(1): $(BUILD)/sim/$(1)/sim
$(BUILD)/sim/$(1)/sim: $$($(1)_SRCS) $$($(1)_CSRCS) $$($(1)_DEPS) $(wildcard dv/tb/build.mk dv/unit/*/build.mk dv/formal/build.mk)
	mkdir -p $(BUILD)/sim/$(1)
	$(VERILATOR) $(SIM_FLAGS) --top-module $$($(1)_TOP) -Mdir $(BUILD)/sim/$(1) -o sim \
	  $$(if $$($(1)_JOBS),,--output-groups 2) \
	  $$($(1)_VFLAGS) $$($(1)_SRCS) $$($(1)_CSRCS) > $(BUILD)/sim/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/sim/$(1)/build.log; exit 1; }
	cd $(BUILD)/sim/$(1) && for f in *.cpp; do \
	  if [ $$$$(stat -c %s $$$$f) -gt $(LARGE_BYTES) ]; then \
	    echo "$$$${f%.cpp}.o: OPT_FAST = \$$$$(OPT_SLOW)"; \
	    echo "$$$${f%.cpp}.o: VK_PCH_I_FAST = \$$$$(VK_PCH_I_SLOW)"; \
	    echo "$$$${f%.cpp}.o: \$$$$(VK_PCH_H).slow.gch"; \
	  fi; \
	done > large.mk
	$(MAKE) --no-print-directory -C $(BUILD)/sim/$(1) -f V$$($(1)_TOP).mk -f large.mk -j$$(or $$($(1)_JOBS),2) \
	  $(if $(SIM_OPT),OPT_FAST=$(SIM_OPT)) sim \
	  >> $(BUILD)/sim/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/sim/$(1)/build.log; exit 1; }
endef
$(foreach b,$(BUILDS),$(eval $(call SIM_RULE,$(b))))

clean:
	rm -rf $(BUILD)

# physical design, outside CI: full-size synthesis with timing, layout of the reduced blocks and
# the gate-level reset check, all through the OpenROAD flow that FLOW_HOME points at
PD         ?= $(BUILD)/pd
PD_CORES   ?= $(JOBS)
# every unit is laid out on its own; those past the flow's 40,000 cells at their layout size (see
# syn/config.mk). the slice and port group glue is timed by make synth-link, not laid out
PD_BLOCKS  ?= err mem csr own_reduced snp_reduced trk_reduced xbar_reduced port_reduced \
              ord_reduced dat_reduced
PD_UNITS   ?= port_group port ord dat xbar trk own snp mem err csr
PD_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PD)) NUM_CORES=$(PD_CORES)
pd_results  = $(abspath $(PD))/results/asap7/bhm_$(1)/base
pd_reports  = $(abspath $(PD))/reports/asap7/bhm_$(1)/base
pd_logs     = $(abspath $(PD))/logs/asap7/bhm_$(1)/base
GLS_CELLS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: synth synth-units pnr gls pd-flow
.PHONY: $(addprefix synth-,top slice slice_full rr_arb $(PD_UNITS) $(PD_BLOCKS)) $(addprefix pnr-,$(PD_BLOCKS))
.PHONY: $(addprefix pnr-inputs-,$(PD_BLOCKS))

pd-flow:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	mkdir -p $(PD)

# synthesis and setup timing of one block at the slow corner. SYNTH_HIERARCHICAL=1 on the command
# line maps every module on its own, without optimization across unit boundaries, which lets the
# full slice finish in technology mapping
$(addprefix synth-,top slice slice_full rr_arb $(sort $(PD_UNITS) $(PD_BLOCKS))): synth-%: pd-flow
	$(PD_FLOW) BHM_BLOCK=$* $(call pd_results,$*)/1_2_yosys.v
	BHM_TOP=bhm_$(patsubst %_full,%,$(*:_reduced=)) BHM_NAME=bhm_$* BHM_NETLIST=$(call pd_results,$*)/1_2_yosys.v \
	  BHM_SDC=syn/bhm.sdc BHM_OUT=$(PD) \
	  BHM_LIBS="$$($(PD_FLOW) -s BHM_BLOCK=$* print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(PD)/bhm_$*_sta.log
	{ echo "== bhm_$* at the slow corner, before placement"; \
	  grep -h "^Elapsed time" $(addprefix $(call pd_logs,$*)/,1_1_yosys_canonicalize.log 1_2_yosys.log); \
	  sed -n '/=== design hierarchy ===/,$$p' $(call pd_reports,$*)/synth_stat.txt | grep -m1 -E "cells$$" || \
	    grep -m1 -iE "cells" $(call pd_reports,$*)/synth_stat.txt; \
	  grep -m1 -i "chip area for top module" $(call pd_reports,$*)/synth_stat.txt || \
	    grep -m1 -i "chip area" $(call pd_reports,$*)/synth_stat.txt; \
	  cat $(PD)/bhm_$*_timing.txt; echo; } > $(PD)/bhm_$*_summary.txt

# the whole block is timed from its distinct units, each synthesized once at full size, linked
# under the glue netlist of LINK_TOP (its own logic with every unit as a black box). the netlist of
# PORT 0 or SLICE 0 stands for every instance of its unit, because those parameters only set
# constant fields and pick which port's mode bits a port reads. LINK_NETLISTS can name netlists
# built elsewhere
LINK_TOP              ?= top
LINK_UNITS_top         = port ord dat xbar trk snp own mem err csr
LINK_UNITS_slice       = trk snp own mem
LINK_UNITS_port_group  = port ord dat
LINK_NETLISTS         ?= $(PD)/bhm_glue_$(LINK_TOP).v \
                         $(foreach b,$(LINK_UNITS_$(LINK_TOP)),$(call pd_results,$(b))/1_2_yosys.v)

.PHONY: synth-link
synth: $(addprefix synth-,$(LINK_UNITS_$(LINK_TOP)))
	$(MAKE) --no-print-directory synth-link

# OpenSTA's netlist reader takes no parameter values on an instance, so they are dropped from the
# unit instances of the glue netlist
synth-link: pd-flow
	$(PD_FLOW) BHM_BLOCK=glue_$(LINK_TOP) $(call pd_results,glue_$(LINK_TOP))/1_2_yosys.v
	perl -0pe 's/\b(bhm_\w+) #\((?:[^()]|\([^()]*\))*\)\s*/$$1 /g' \
	  $(call pd_results,glue_$(LINK_TOP))/1_2_yosys.v > $(PD)/bhm_glue_$(LINK_TOP).v
	BHM_TOP=bhm_$(LINK_TOP) BHM_NAME=bhm_link_$(LINK_TOP) BHM_NETLIST="$(LINK_NETLISTS)" \
	  BHM_SDC=syn/bhm.sdc BHM_OUT=$(PD) \
	  BHM_LIBS="$$($(PD_FLOW) -s BHM_BLOCK=glue_$(LINK_TOP) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit syn/sta_link.tcl > $(PD)/bhm_link_$(LINK_TOP)_sta.log
	{ echo "== bhm_$(LINK_TOP) linked from unit netlists, slow corner, before placement"; \
	  for n in $(LINK_NETLISTS); do ls -l --time-style=+%FT%T%z $$n; done; \
	  cat $(PD)/bhm_link_$(LINK_TOP)_timing.txt; echo; \
	  cat $(PD)/bhm_link_$(LINK_TOP)_boundary.txt; } > $(PD)/bhm_link_$(LINK_TOP)_summary.txt
	cat $(PD)/bhm_link_$(LINK_TOP)_summary.txt

synth-units: $(addprefix synth-,$(PD_UNITS))
	cat $(addprefix $(PD)/bhm_,$(addsuffix _summary.txt,$(PD_UNITS))) > $(PD)/synth_units_summary.txt
	cat $(PD)/synth_units_summary.txt

pnr: $(addprefix pnr-,$(PD_BLOCKS))

$(addprefix pnr-,$(PD_BLOCKS)): pnr-%: pd-flow
	$(PD_FLOW) BHM_BLOCK=$*
	$(PYTHON) syn/pnr_check.py $(call pd_logs,$*) $(call pd_reports,$*) | tee $(PD)/bhm_$*_pnr.txt

# hold and setup of every input bit of a routed block at both corners, with its extracted parasitics
$(addprefix pnr-inputs-,$(PD_BLOCKS)): pnr-inputs-%: pd-flow
	echo "source $(abspath syn/pnr_inputs.tcl)" | $(PD_FLOW) BHM_BLOCK=$* GUI_TIMING=1 open_6_final.odb
	@for c in setup hold; do for k in WC BC; do \
	  awk -v c=$$c -v k=$$k '$$1 == c && $$2 == k && $$4 < 1e29' $(call pd_reports,$*)/bhm_inputs.txt | \
	    sort -k4 -g | sed -n '1s/^/worst input: /p'; done; done

# gate-level reset check from unknown state, on the netlist that the layout of GLS_BLOCK uses
GLS_BLOCK  ?= slice

gls: pd-flow
	$(PD_FLOW) BHM_BLOCK=$(GLS_BLOCK) $(call pd_results,$(GLS_BLOCK))/1_2_yosys.v
	mkdir -p $(PD)/gls_$(GLS_BLOCK)
	iverilog -g2012 -o $(PD)/gls_$(GLS_BLOCK)/sim -s bhm_gls_$(GLS_BLOCK)_tb \
	  syn/bhm_gls_$(GLS_BLOCK)_tb.sv $(call pd_results,$(GLS_BLOCK))/1_2_yosys.v syn/models/*.v \
	  $(GLS_CELLS) > $(PD)/gls_$(GLS_BLOCK)/build.log 2>&1 || { tail -n 20 $(PD)/gls_$(GLS_BLOCK)/build.log; exit 1; }
	vvp -n $(PD)/gls_$(GLS_BLOCK)/sim | tee $(PD)/gls_$(GLS_BLOCK)/sim.log
	grep -q "^TEST PASSED" $(PD)/gls_$(GLS_BLOCK)/sim.log

# top-level tests of dv/tb/tests.txt with the memory masters, the error unit and the register unit
# as their synthesized netlists on the ASAP7 cell models, and every RAM wrapper of the RTL units on
# the register file tiles. the memory master is synthesized once for each SLICE value (slice 0 is
# the mem block that is laid out), and its netlists are renamed apart for syn/bhm_gls_mem.sv
GLS_TOP_TESTS ?= top_random_strict
GLS_GATE      := mem_slice0 mem_slice1 mem_slice2 mem_slice3 err csr
gls_block      = $(if $(filter mem_slice0,$(1)),mem,$(1))

# every netlist is a hierarchical block, translated and compiled on its own, because flattened
# into the top testbench the netlists take Verilator about 45 CPU minutes and 5 GB to translate
GLS_VFLAGS    := --hierarchical syn/bhm_gls.vlt --build-jobs $(JOBS)

tb_gls_TOP    := bhm_tb
tb_gls_SRCS    = $(filter-out rtl/bhm_mem.sv rtl/bhm_err.sv rtl/bhm_csr.sv,$(RTL_SRCS)) \
                 syn/bhm_gls_mem.sv $(foreach u,$(GLS_GATE),$(PD)/gls_top/bhm_$(u).v) \
                 $(wildcard syn/models/fakeregfile_*.v) $(GLS_CELLS) $(tb_BENCH)
tb_gls_DEPS   := $(tb_DEPS) syn/bhm_gls.vlt
tb_gls_CSRCS  := $(tb_CSRCS)
tb_gls_VFLAGS := -Idv/tb +define+BHM_ASAP7_MACROS -Wno-PINNOTFOUND $(GLS_VFLAGS)
tb_gls_JOBS   := $(JOBS)
$(eval $(call SIM_RULE,tb_gls))

# the memory master's unit tests on the same netlists
GLS_MEM_TESTS ?= $(shell awk '$$2 == "mem" { print $$1 }' dv/unit/mem/tests.txt)
mem_gls_TOP    := tb_mem
mem_gls_SRCS    = rtl/bhm_pkg.sv syn/bhm_gls_mem.sv \
                  $(foreach u,$(filter mem_%,$(GLS_GATE)),$(PD)/gls_top/bhm_$(u).v) \
                  $(wildcard syn/models/fakeregfile_*.v) $(GLS_CELLS) dv/unit/mem/tb_mem.sv
mem_gls_DEPS   := syn/bhm_gls.vlt
mem_gls_VFLAGS := -Wno-PINNOTFOUND $(GLS_VFLAGS)
$(eval $(call SIM_RULE,mem_gls))

.PHONY: gls-netlists gls-top gls-mem sim-tb_gls sim-mem_gls

# runs tests $(2) of list $(1), rows of build $(3), on simulation build $(4), with the seeds that
# dv/run_tests.py gives them and its pass rule
define GLS_RUN
	for t in $(2); do \
	  grep -qE "^$$t\s+$(3)\s" $(1) || { echo "$$t: no such test of build $(3)"; exit 1; }; \
	  args=$$(awk -v t=$$t '$$1 == t && $$2 == "$(3)" { $$1 = $$2 = ""; print }' $(1) | xargs); \
	  seed=$$(echo " $$args " | sed -n 's/.* +seed=\([0-9]*\) .*/\1/p'); \
	  case " $$args " in *" +verilator+seed+"*) ;; *) args="+verilator+seed+$${seed:-1} $$args";; esac; \
	  log=$(PD)/gls_top/$$t.log; \
	  echo "$(BUILD)/sim/$(4)/sim +verilator+rand+reset+2 $$args" > $$log; \
	  $(BUILD)/sim/$(4)/sim +verilator+rand+reset+2 $$args >> $$log 2>&1 || { tail -n 20 $$log; exit 1; }; \
	  grep -q "^TEST PASSED" $$log && ! grep -qE "^TEST FAILED|%Error|Assertion failed" $$log \
	    || { tail -n 20 $$log; exit 1; }; \
	  echo "PASS $$t on $(4)"; \
	done
endef

gls-netlists: pd-flow
	$(foreach u,$(GLS_GATE),$(PD_FLOW) BHM_BLOCK=$(call gls_block,$(u)) \
	  $(call pd_results,$(call gls_block,$(u)))/1_2_yosys.v &&) true
	mkdir -p $(PD)/gls_top
	$(foreach u,$(GLS_GATE),sed '/^module /s/^module bhm_mem\b/module bhm_$(u)/' \
	  $(call pd_results,$(call gls_block,$(u)))/1_2_yosys.v > $(PD)/gls_top/bhm_$(u).new && \
	  { cmp -s $(PD)/gls_top/bhm_$(u).new $(PD)/gls_top/bhm_$(u).v || \
	    mv $(PD)/gls_top/bhm_$(u).new $(PD)/gls_top/bhm_$(u).v; } &&) rm -f $(PD)/gls_top/*.new

gls-top: gls-netlists
	$(MAKE) --no-print-directory sim-tb_gls
	$(call GLS_RUN,dv/tb/tests.txt,$(GLS_TOP_TESTS),tb,tb_gls)

gls-mem: gls-netlists
	$(MAKE) --no-print-directory sim-mem_gls
	$(call GLS_RUN,dv/unit/mem/tests.txt,$(GLS_MEM_TESTS),mem,mem_gls)

# mutants: deliberate one-line faults listed in dv/mutants/mutants.tsv, each applied to a copy of
# the committed repository and run against its test; a unit's rows run once its own tests pass
MUTANT_UNITS := csr dat mem ord port snp trk xbar
MUTANTS      ?=

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs 3 --units '$(MUTANT_UNITS)' $(MUTANTS)
