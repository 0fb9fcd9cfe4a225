[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pd_mem_idlist_fv -G DEPTH=4 -G ID_W=2 pd_fifo.v pd_mem_idlist.v pd_mem_idlist_fv.sv
prep -top pd_mem_idlist_fv

[files]
../../rtl/common/pd_fifo.v
../../rtl/mem/pd_mem_idlist.v
pd_mem_idlist_fv.sv
