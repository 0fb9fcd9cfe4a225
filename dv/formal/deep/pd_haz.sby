[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top pd_haz_fv -D PD_FV_DEEP pd_fifo.v pd_ram_1r1w.v pd_haz_tbl.v pd_haz_park.v pd_haz.v pd_haz_fv.sv
prep -top pd_haz_fv

[files]
pd_params.vh ../pd_haz_params.vh
pd_defs.vh ../pd_haz_defs.vh
../../../rtl/haz/pd_haz.vh
../../../rtl/common/pd_fifo.v
../../../rtl/common/pd_ram_1r1w.v
../../../rtl/haz/pd_haz_tbl.v
../../../rtl/haz/pd_haz_park.v
../../../rtl/haz/pd_haz.v
../pd_haz_fv.sv
