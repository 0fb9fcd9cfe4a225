[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top pd_wds_fv -I . pd_ram_1r1w_stub.sv pd_wds.v pd_wds_fv.sv
prep -top pd_wds_fv

[files]
../../rtl/include/pd_params.vh
../../rtl/hin/pd_wds.v
pd_ram_1r1w_stub.sv
pd_wds_fv.sv
