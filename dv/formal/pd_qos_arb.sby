[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 85

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top pd_qos_arb_fv pd_qos_arb.v pd_qos_arb_fv.sv
prep -top pd_qos_arb_fv

[files]
../../rtl/qos/pd_qos_arb.v
pd_qos_arb_fv.sv
