[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top pd_wds_fv -I . pd_ram_1r1w_stub.sv pd_wds.v pd_wds_fv.sv
prep -top pd_wds_fv

[files]
../../rtl/include/pd_params.vh
../../rtl/hin/pd_wds.v
pd_ram_1r1w_stub.sv
pd_wds_fv.sv
