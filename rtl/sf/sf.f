+incdir+rtl/include
rtl/sf/pd_sf_lane_row.v
rtl/sf/pd_sf_lane_park.v
rtl/sf/pd_sf_lane_walk.v
rtl/sf/pd_sf_lane.v
rtl/sf/pd_sf_trk_pick.v
rtl/sf/pd_sf_trk.v
rtl/sf/pd_sf_snp.v
rtl/sf/pd_sf_walk.v
rtl/sf/pd_sf.v
