-f rtl/common/common.f
-f rtl/haz/haz.f
dv/sva/pd_haz_sva.sv
dv/sva/pd_fifo_fv_sva.sv
dv/sva/pd_haz_tbl_fv_sva.sv
dv/sva/pd_haz_fv_sva.sv
