+define+PD_REDUCED_IDS
-f dv/unit/pd_mem/files.f
dv/unit/pd_mem/tb_pd_mem.sv
