BUILDS += csr
csr_TOP    := tb_csr
csr_SRCS   := rtl/bhm_pkg.sv rtl/bhm_fifo.sv rtl/bhm_rr_arb.sv rtl/bhm_err.sv rtl/bhm_csr_cnt.sv \
              rtl/bhm_csr.sv dv/unit/csr/tb_csr.sv
csr_CSRCS  :=
csr_VFLAGS :=
