+define+PD_REDUCED
-f dv/unit/pd_sf/files.f
dv/unit/pd_sf/tb_pd_sf.sv
