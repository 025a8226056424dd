rtl/bhm_pkg.sv
rtl/bhm_fifo.sv
rtl/bhm_rr_arb.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_port.sv
rtl/bhm_ord.sv
rtl/bhm_dat.sv
rtl/bhm_xbar.sv
rtl/bhm_snp.sv
rtl/bhm_mem.sv
rtl/bhm_slice.sv
rtl/bhm_err.sv
rtl/bhm_csr.sv
rtl/bhm_top.sv
