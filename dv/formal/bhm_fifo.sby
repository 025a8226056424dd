[tasks]
prove_d3 prove d3
prove_d4 prove d4
cover_d3 cover d3

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d3: read_slang -D FORMAL -G DEPTH=3 --top bhm_fifo_fv bhm_fifo.sv bhm_fifo_fv.sv
d4: read_slang -D FORMAL -G DEPTH=4 --top bhm_fifo_fv bhm_fifo.sv bhm_fifo_fv.sv
prep -top bhm_fifo_fv

[files]
../../rtl/bhm_fifo.sv
bhm_fifo_fv.sv
