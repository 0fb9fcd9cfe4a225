-f rtl/common/common.f
-f rtl/sf/sf.f
dv/sva/pd_sf_sva.sv
dv/sva/pd_sf_trk_fv_sva.sv
dv/sva/pd_sf_inv_fv_sva.sv
dv/sva/pd_sf_lane_sva.sv
dv/sva/pd_sf_walk_sva.sv
+incdir+dv/unit/pd_sf
dv/unit/pd_sf/pd_sf_ref.sv
dv/sva/pd_fifo_fv_sva.sv
