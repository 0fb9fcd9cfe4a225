rtl/sf/pd_sf_trk_pick.v
