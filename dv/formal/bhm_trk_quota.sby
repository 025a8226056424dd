[tasks]
prove_rd prove rd
prove_wr prove wr
prove_small prove small
cover_small cover small

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
wr: read_slang -D FORMAL -G READ=0 --top bhm_trk_quota_fv bhm_pkg.sv bhm_trk_quota.sv bhm_trk_quota_fv.sv
rd: read_slang -D FORMAL -G READ=1 --top bhm_trk_quota_fv bhm_pkg.sv bhm_trk_quota.sv bhm_trk_quota_fv.sv
small: read_slang -D FORMAL -G TOTAL=12 -G RESERVE=2 -G CAP=5 --top bhm_trk_quota_fv bhm_pkg.sv bhm_trk_quota.sv bhm_trk_quota_fv.sv
prep -top bhm_trk_quota_fv

[files]
../../rtl/bhm_pkg.sv
../../rtl/bhm_trk_quota.sv
bhm_trk_quota_fv.sv
