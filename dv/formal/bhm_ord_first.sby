[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 2

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top bhm_ord_first_fv bhm_ord_first.sv bhm_ord_first_fv.sv
prep -top bhm_ord_first_fv

[files]
../../rtl/bhm_ord_first.sv
bhm_ord_first_fv.sv
