BUILDS += mem
mem_TOP    := tb_mem
mem_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_mem_ramq.sv rtl/bhm_mem.sv dv/unit/mem/tb_mem.sv
mem_CSRCS  :=
mem_VFLAGS :=
