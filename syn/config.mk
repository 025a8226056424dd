# one configuration for every block, picked with BHM_BLOCK: slice is one slice at reduced tracker
# counts, slice_full the same at full size, mem_slice<n> the memory master of slice n, rr_arb the
# round-robin arbiter at the width of the tracker's snoop issue pick, glue_<name> is bhm_<name>
# with every unit left as a black box, and any other name (top, port_group, trk, xbar, ...) is the
# module bhm_<name> at its default size. the layout sizes, for units past the flow's 40,000 cells:
# trk_reduced, snp_reduced and own_reduced are the slice's units at 16 read and 8 write trackers,
# xbar_reduced is the crossbar of one port and two slices, and port_reduced, ord_reduced and
# dat_reduced are the port group's units with the sizes of bhm_pkg under BHM_LAYOUT_REDUCED
BHM_BLOCK ?= slice
BHM_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

ifeq ($(BHM_BLOCK),slice)
  export DESIGN_NAME = bhm_slice
  export VERILOG_TOP_PARAMS = RD_TRK 16 WR_TRK 8
else ifeq ($(BHM_BLOCK),slice_full)
  export DESIGN_NAME = bhm_slice
else ifneq ($(filter trk_reduced snp_reduced own_reduced,$(BHM_BLOCK)),)
  export DESIGN_NAME = bhm_$(BHM_BLOCK:_reduced=)
  export VERILOG_TOP_PARAMS = RD_TRK 16 WR_TRK 8
else ifeq ($(BHM_BLOCK),xbar_reduced)
  export DESIGN_NAME = bhm_xbar
  export VERILOG_TOP_PARAMS = PORTS 1 SLICES 2
else ifneq ($(filter port_reduced ord_reduced dat_reduced,$(BHM_BLOCK)),)
  export DESIGN_NAME = bhm_$(BHM_BLOCK:_reduced=)
  BHM_SIZE_DEFINES = -DBHM_LAYOUT_REDUCED
else ifneq ($(filter mem_slice%,$(BHM_BLOCK)),)
  export DESIGN_NAME = bhm_mem
  export VERILOG_TOP_PARAMS = SLICE $(BHM_BLOCK:mem_slice%=%)
else ifeq ($(BHM_BLOCK),rr_arb)
  export DESIGN_NAME = bhm_rr_arb
  export VERILOG_TOP_PARAMS = N 192
else ifneq ($(filter glue_%,$(BHM_BLOCK)),)
  export DESIGN_NAME = bhm_$(BHM_BLOCK:glue_%=%)
  export SYNTH_BLACKBOXES = bhm_port bhm_ord bhm_dat bhm_xbar bhm_trk bhm_snp bhm_own bhm_mem \
                            bhm_err bhm_csr
else
  export DESIGN_NAME = bhm_$(BHM_BLOCK)
endif
export DESIGN_NICKNAME = bhm_$(BHM_BLOCK)

BHM_RTL := $(shell sed -e 's/\#.*//' $(BHM_ROOT)/rtl/bhm.f)
BHM_RTL += $(filter-out $(BHM_RTL),$(if $(wildcard $(BHM_ROOT)/rtl/bhm_port_group.sv),rtl/bhm_port_group.sv))
export VERILOG_FILES = $(addprefix $(BHM_ROOT)/,$(BHM_RTL))
export VERILOG_DEFINES = -DBHM_ASAP7_MACROS $(BHM_SIZE_DEFINES)
export SDC_FILE = $(BHM_ROOT)/syn/bhm.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=

# 1R1W register files behind bhm_ram_1r1w
BHM_RF := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(BHM_RF),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BHM_RF),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the tracker's 5,936 pins need more edge than a 40 % core gives (PPL-0024), and the owner unit's
# routing overflowed at 40 % (GRT-0116, mostly on M6 and M4)
export CORE_UTILIZATION = $(if $(filter trk% own%,$(BHM_BLOCK)),30,40)
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export NUM_CORES ?= 3
export TAPCELL_TCL = $(BHM_ROOT)/syn/tapcell.tcl

# per-corner slack and routing state for syn/pnr_check.py
export POST_FINAL_REPORT_TCL = $(BHM_ROOT)/syn/pnr_signoff.tcl
