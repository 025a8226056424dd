[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 11

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top bhm_credit_fv bhm_pkg.sv bhm_port_pkg.sv bhm_fifo.sv bhm_port_w.sv bhm_xq_model_fv.sv bhm_credit_fv.sv
prep -top bhm_credit_fv

[files]
../../rtl/bhm_pkg.sv
../../rtl/bhm_port_pkg.sv
../../rtl/bhm_fifo.sv
../../rtl/bhm_port_w.sv
bhm_xq_model_fv.sv
bhm_credit_fv.sv
