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
read_slang --top pd_hin_free_list_fv -G DEPTH=4 -G IDX_W=2 pd_hin_free_list.v pd_hin_free_list_fv.sv
prep -top pd_hin_free_list_fv

[files]
../../rtl/hin/pd_hin_free_list.v
pd_hin_free_list_fv.sv
