[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top bhm_win_fv bhm_pkg.sv bhm_win.sv bhm_win_fv.sv
prep -top bhm_win_fv

[files]
../../rtl/bhm_pkg.sv
../../rtl/bhm_win.sv
bhm_win_fv.sv
