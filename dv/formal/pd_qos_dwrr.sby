[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top pd_qos_dwrr_fv -I . pd_qos_dwrr.v pd_qos_dwrr_fv.sv
prep -top pd_qos_dwrr_fv

[files]
../../rtl/include/pd_params.vh
../../rtl/qos/pd_qos_dwrr.v
pd_qos_dwrr_fv.sv
