BUILDS += snp
snp_TOP    := tb_snp
snp_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_ord_first.sv rtl/bhm_snp_pkg.sv rtl/bhm_snp_resq.sv rtl/bhm_snp_tmr.sv rtl/bhm_snp_out.sv rtl/bhm_snp.sv dv/unit/snp/tb_snp.sv
snp_CSRCS  :=
snp_VFLAGS :=

# the same bench on the layout build of the RAM wrapper: every array over 4,096 bits is built from
# the register file tiles, run on their simulation models
BUILDS += snp_tiles
snp_tiles_TOP    := tb_snp
snp_tiles_SRCS   := $(snp_SRCS) $(wildcard syn/models/fakeregfile_*.v)
snp_tiles_CSRCS  :=
snp_tiles_VFLAGS := +define+BHM_ASAP7_MACROS
