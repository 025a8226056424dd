[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 11

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top bhm_rcredit_fv bhm_pkg.sv bhm_port_pkg.sv bhm_fifo.sv bhm_win.sv bhm_port_ar.sv bhm_xq_model_fv.sv bhm_rcredit_fv.sv
prep -top bhm_rcredit_fv

[files]
../../rtl/bhm_pkg.sv
../../rtl/bhm_port_pkg.sv
../../rtl/bhm_fifo.sv
../../rtl/bhm_win.sv
../../rtl/bhm_port_ar.sv
bhm_xq_model_fv.sv
bhm_rcredit_fv.sv
