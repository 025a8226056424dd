[tasks]
prove_free prove free
prove_bounded prove bounded
cover_free cover free
cover_bounded cover bounded

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
free: read_slang -D FORMAL -G ENV=0 --top bhm_own_isnp_fv bhm_pkg.sv bhm_trk_pkg.sv bhm_rr_arb.sv bhm_own_isnp.sv bhm_own_isnp_fv.sv
bounded: read_slang -D FORMAL -G ENV=1 --top bhm_own_isnp_fv bhm_pkg.sv bhm_trk_pkg.sv bhm_rr_arb.sv bhm_own_isnp.sv bhm_own_isnp_fv.sv
prep -top bhm_own_isnp_fv

[files]
../../rtl/bhm_pkg.sv
../../rtl/bhm_trk_pkg.sv
../../rtl/bhm_rr_arb.sv
../../rtl/bhm_own_isnp.sv
bhm_own_isnp_fv.sv
