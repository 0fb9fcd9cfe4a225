[tasks]
prove
cover
cover_end

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 28
cover: skip 24
cover_end: mode cover
cover_end: depth 28
cover_end: skip 24

[engines]
prove: smtbmc boolector
cover: smtbmc yices
cover_end: smtbmc yices

[script]
prove: read_slang --top pd_sf_coh_fv -I . pd_fifo.v pd_ram_1r1w.v pd_sf_lane_row.v pd_sf_lane_park.v pd_sf_lane_walk.v pd_sf_lane.v pd_sf_trk_pick.v pd_sf_trk.v pd_sf_walk.v pd_sf_coh_fv.sv
# the cover searches keep host requests alone, so that they reach the depth of the deep covers
cover: read_slang -D PD_FV_DEEP_COVERS -D PD_FV_COVER_QUIET --top pd_sf_coh_fv -I . pd_fifo.v pd_ram_1r1w.v pd_sf_lane_row.v pd_sf_lane_park.v pd_sf_lane_walk.v pd_sf_lane.v pd_sf_trk_pick.v pd_sf_trk.v pd_sf_walk.v pd_sf_coh_fv.sv
cover_end: read_slang -D PD_FV_END_COVERS -D PD_FV_COVER_QUIET --top pd_sf_coh_fv -I . pd_fifo.v pd_ram_1r1w.v pd_sf_lane_row.v pd_sf_lane_park.v pd_sf_lane_walk.v pd_sf_lane.v pd_sf_trk_pick.v pd_sf_trk.v pd_sf_walk.v pd_sf_coh_fv.sv
# undriven nets and x constants become free inputs before opt can fold them
setundef -anyseq
prep -top pd_sf_coh_fv
flatten
# the shifts of part-select writes leave x bits in unselected mux inputs
techmap
opt -fast
setundef -anyseq

[files]
pd_params.vh ../pd_sf_coh_params.vh
../../../rtl/include/pd_defs.vh
../../../rtl/common/pd_fifo.v
../../../rtl/common/pd_ram_1r1w.v
../../../rtl/sf/pd_sf_lane_row.v
../../../rtl/sf/pd_sf_lane_park.v
../../../rtl/sf/pd_sf_lane_walk.v
../../../rtl/sf/pd_sf_lane.v
../../../rtl/sf/pd_sf_trk_pick.v
../../../rtl/sf/pd_sf_trk.v
../../../rtl/sf/pd_sf_walk.v
../pd_sf_coh_fv.sv
