BUILDS += mem
mem_TOP    := tb_mem
mem_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_mem_ramq.sv rtl/bhm_mem.sv dv/unit/mem/tb_mem.sv
mem_CSRCS  :=
mem_VFLAGS :=

# the same bench on the layout build of the RAM wrapper: every array over 4,096 bits is built from
# the register file tiles, run on their simulation models
BUILDS += mem_tiles
mem_tiles_TOP    := tb_mem
mem_tiles_SRCS   := $(mem_SRCS) $(wildcard syn/models/fakeregfile_*.v)
mem_tiles_CSRCS  :=
mem_tiles_VFLAGS := +define+BHM_ASAP7_MACROS
