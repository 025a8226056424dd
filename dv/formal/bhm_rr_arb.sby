[tasks]
prove_n3 prove n3
prove_n4 prove n4
prove_n16 prove n16
cover_n4 cover n4

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n3: read_slang -D FORMAL -G N=3 --top bhm_rr_arb_fv bhm_rr_arb.sv bhm_rr_arb_fv.sv
n4: read_slang -D FORMAL -G N=4 --top bhm_rr_arb_fv bhm_rr_arb.sv bhm_rr_arb_fv.sv
n16: read_slang -D FORMAL -G N=16 --top bhm_rr_arb_fv bhm_rr_arb.sv bhm_rr_arb_fv.sv
prep -top bhm_rr_arb_fv

[files]
../../rtl/bhm_rr_arb.sv
bhm_rr_arb_fv.sv
