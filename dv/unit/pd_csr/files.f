-f rtl/common/common.f
-f rtl/map/map.f
-f rtl/csr/csr.f
dv/sva/pd_map_sva.sv
dv/sva/pd_csr_sva.sv
dv/sva/pd_map_own_fv_sva.sv
