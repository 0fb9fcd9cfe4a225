[tasks]
bmc
cover
cover_omh

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
cover_omh: mode cover
cover_omh: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices
cover_omh: smtbmc yices

[script]
~cover_omh: read_slang --top pd_sf_coh_fv -I . pd_fifo.v pd_ram_1r1w.v pd_sf_lane_row.v pd_sf_lane_park.v pd_sf_lane_walk.v pd_sf_lane.v pd_sf_trk_pick.v pd_sf_trk.v pd_sf_walk.v pd_sf_coh_fv.sv
cover_omh: read_slang -D PD_FV_OMH_COVERS -D PD_FV_COVER_QUIET --top pd_sf_coh_fv -I . pd_fifo.v pd_ram_1r1w.v pd_sf_lane_row.v pd_sf_lane_park.v pd_sf_lane_walk.v pd_sf_lane.v pd_sf_trk_pick.v pd_sf_trk.v pd_sf_walk.v pd_sf_coh_fv.sv
# undriven nets and x constants become free inputs before opt can fold them
setundef -anyseq
prep -top pd_sf_coh_fv
flatten
# the shifts of part-select writes leave x bits in unselected mux inputs
techmap
opt -fast
setundef -anyseq

[files]
pd_params.vh pd_sf_coh_params.vh
../../rtl/include/pd_defs.vh
../../rtl/common/pd_fifo.v
../../rtl/common/pd_ram_1r1w.v
../../rtl/sf/pd_sf_lane_row.v
../../rtl/sf/pd_sf_lane_park.v
../../rtl/sf/pd_sf_lane_walk.v
../../rtl/sf/pd_sf_lane.v
../../rtl/sf/pd_sf_trk_pick.v
../../rtl/sf/pd_sf_trk.v
../../rtl/sf/pd_sf_walk.v
pd_sf_coh_fv.sv
