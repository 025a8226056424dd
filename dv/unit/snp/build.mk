BUILDS += snp
snp_TOP    := tb_snp
snp_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_ram_1r1w.sv rtl/bhm_ord_first.sv rtl/bhm_snp_pkg.sv rtl/bhm_snp_resq.sv rtl/bhm_snp_tmr.sv rtl/bhm_snp_out.sv rtl/bhm_snp.sv dv/unit/snp/tb_snp.sv
snp_CSRCS  :=
snp_VFLAGS :=
