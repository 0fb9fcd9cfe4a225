[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top pd_sf_trk_fv pd_sf_trk_pick.v pd_sf_trk.v pd_sf_trk_fv.sv
prep -top pd_sf_trk_fv

[files]
pd_params.vh pd_sf_trk_params.vh
../../rtl/include/pd_defs.vh
../../rtl/sf/pd_sf_trk_pick.v
../../rtl/sf/pd_sf_trk.v
pd_sf_trk_fv.sv
