SLICE_CORE_SRCS := rtl/bhm_pkg.sv rtl/bhm_trk_pkg.sv rtl/bhm_fifo.sv rtl/bhm_rr_arb.sv \
  rtl/bhm_ram_1r1w.sv rtl/bhm_trk_cam.sv rtl/bhm_trk_elect.sv rtl/bhm_trk_quota.sv rtl/bhm_trk_adm.sv \
  rtl/bhm_trk_srch.sv rtl/bhm_trk_yield.sv rtl/bhm_trk_tbl_rd.sv rtl/bhm_trk_tbl.sv rtl/bhm_trk_iss.sv rtl/bhm_trk_rdret.sv rtl/bhm_trk.sv \
  rtl/bhm_own_isnp.sv rtl/bhm_own_cpl.sv rtl/bhm_own_buf.sv rtl/bhm_own.sv \
  rtl/bhm_snp_pkg.sv rtl/bhm_ord_first.sv rtl/bhm_snp_resq.sv rtl/bhm_snp_tmr.sv rtl/bhm_snp_out.sv rtl/bhm_snp.sv rtl/bhm_mem_ramq.sv rtl/bhm_mem.sv rtl/bhm_slice.sv

BUILDS += slice_small
slice_small_TOP    := tb_slice
slice_small_SRCS   := $(SLICE_CORE_SRCS) dv/unit/trk/tb_slice.sv
slice_small_CSRCS  :=
slice_small_VFLAGS := -Idv/unit/trk -GRD_TRK=16 -GWR_TRK=8
slice_small_DEPS   := dv/unit/trk/tb_slice_tests.svh dv/unit/trk/tb_slice_perf.svh

BUILDS += slice_full
slice_full_TOP    := tb_slice
slice_full_SRCS   := $(SLICE_CORE_SRCS) dv/unit/trk/tb_slice.sv
slice_full_CSRCS  :=
slice_full_VFLAGS := -Idv/unit/trk -GRD_TRK=128 -GWR_TRK=64
slice_full_DEPS   := dv/unit/trk/tb_slice_tests.svh dv/unit/trk/tb_slice_perf.svh

BUILDS += quota
quota_TOP    := tb_quota
quota_SRCS   := rtl/bhm_pkg.sv rtl/bhm_trk_pkg.sv rtl/bhm_trk_quota.sv dv/unit/trk/tb_quota.sv
quota_CSRCS  :=
quota_VFLAGS :=
