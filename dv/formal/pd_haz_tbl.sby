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
read_slang --top pd_haz_tbl_fv pd_ram_1r1w.v pd_haz_tbl.v pd_haz_tbl_fv.sv
prep -top pd_haz_tbl_fv

[files]
pd_params.vh pd_haz_tbl_params.vh
../../rtl/haz/pd_haz.vh
../../rtl/common/pd_ram_1r1w.v
../../rtl/haz/pd_haz_tbl.v
pd_haz_tbl_fv.sv
