rtl/bhm_pkg.sv
rtl/bhm_port_pkg.sv
rtl/bhm_trk_pkg.sv
rtl/bhm_snp_pkg.sv
rtl/bhm_csr.sv
rtl/bhm_csr_cnt.sv
rtl/bhm_dat.sv
rtl/bhm_err.sv
rtl/bhm_fifo.sv
rtl/bhm_mem.sv
rtl/bhm_mem_ramq.sv
rtl/bhm_ord_first.sv
rtl/bhm_ord.sv
rtl/bhm_ord_pick.sv
rtl/bhm_ord_select.sv
rtl/bhm_own.sv
rtl/bhm_own_buf.sv
rtl/bhm_own_cpl.sv
rtl/bhm_own_isnp.sv
rtl/bhm_port.sv
rtl/bhm_port_ar.sv
rtl/bhm_port_aw.sv
rtl/bhm_port_b.sv
rtl/bhm_port_r.sv
rtl/bhm_port_w.sv
rtl/bhm_ram_1r1w.sv
rtl/bhm_rr_arb.sv
rtl/bhm_slice.sv
rtl/bhm_snp.sv
rtl/bhm_snp_resq.sv
rtl/bhm_snp_tmr.sv
rtl/bhm_snp_out.sv
rtl/bhm_top.sv
rtl/bhm_trk_quota.sv
rtl/bhm_trk_adm.sv
rtl/bhm_trk_srch.sv
rtl/bhm_trk_yield.sv
rtl/bhm_trk_tbl_rd.sv
rtl/bhm_trk_tbl.sv
rtl/bhm_trk_iss.sv
rtl/bhm_trk_rdret.sv
rtl/bhm_trk.sv
rtl/bhm_trk_cam.sv
rtl/bhm_trk_elect.sv
rtl/bhm_win.sv
rtl/bhm_xbar.sv
rtl/bhm_xbar_route.sv
rtl/bhm_xbar_voq.sv
