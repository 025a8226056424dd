tb_BENCH := dv/tb/bhm_tb_pkg.sv dv/tb/bhm_tb_axi_master.sv dv/tb/bhm_tb_mem.sv \
           dv/tb/bhm_tb_fabric.sv dv/tb/bhm_tb_apb.sv dv/tb/bhm_tb.sv

BUILDS     += tb
tb_TOP     := bhm_tb
tb_SRCS    := $(RTL_SRCS) $(tb_BENCH)
tb_DEPS    := $(wildcard dv/tb/*.svh)
tb_CSRCS   := dv/model/bhm_model.c
tb_VFLAGS  := -Idv/tb
tb_JOBS    := $(JOBS)

# functional cover points, bound into the testbench top for make coverage
ifneq ($(COVERAGE),)
tb_SRCS    += dv/tb/bhm_tb_cover.sv
endif

# the testbench run against a serial behavioural bridge, to check the environment itself
BUILDS       += tb_loop
tb_loop_TOP  := bhm_tb
tb_loop_SRCS := rtl/bhm_pkg.sv dv/tb/bhm_tb_pkg.sv dv/tb/bhm_tb_loopback.sv $(filter-out dv/tb/bhm_tb_pkg.sv,$(tb_BENCH))
tb_loop_CSRCS := dv/model/bhm_model.c
tb_loop_VFLAGS := -Idv/tb +define+BHM_TB_DUT=bhm_tb_loopback +define+BHM_TB_NO_PROBE
tb_loop_DEPS := $(tb_DEPS)
tb_loop_JOBS := $(JOBS)
