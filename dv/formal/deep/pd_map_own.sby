[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 61
cover: mode cover
cover: depth 61

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top pd_map_own_fv -D PD_FV_DEEP -I . pd_ram_1p.v pd_map_host.v pd_map.v pd_rcfg_cmd.v pd_rcfg_dchk_stub.sv pd_rcfg_dmov_stub.sv pd_rcfg_epoch_stub.sv pd_rcfg.v pd_map_own_fv.sv
# undriven nets and x constants become free inputs before opt can fold them
setundef -anyseq
prep -top pd_map_own_fv
flatten
# memories as flops, because the cover solvers stall on array theory
memory_map
# the shifts of part-select writes leave x bits in unselected mux inputs
techmap
opt -fast
setundef -anyseq

[files]
pd_params.vh ../pd_map_own_params.vh
../../../rtl/include/pd_defs.vh
../../../rtl/common/pd_ram_1p.v
../../../rtl/map/pd_map_host.v
../../../rtl/map/pd_map.v
../../../rtl/csr/pd_rcfg_cmd.v
../../../rtl/csr/pd_rcfg.v
../pd_rcfg_dchk_stub.sv
../pd_rcfg_dmov_stub.sv
../pd_rcfg_epoch_stub.sv
../pd_map_own_fv.sv
