-f rtl/common/common.f
-f rtl/hin/hin.f
dv/sva/pd_hin_sva.sv
dv/sva/pd_wds_sva.sv
dv/sva/pd_fifo_fv_sva.sv
dv/sva/pd_hin_free_list_fv_sva.sv
dv/sva/pd_wds_fv_sva.sv
