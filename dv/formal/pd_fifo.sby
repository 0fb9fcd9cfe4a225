[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pd_fifo_fv -G DEPTH=3 -G WIDTH=4 pd_fifo.v pd_fifo_fv.sv
prep -top pd_fifo_fv

[files]
../../rtl/common/pd_fifo.v
pd_fifo_fv.sv
