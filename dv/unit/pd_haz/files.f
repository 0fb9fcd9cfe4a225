-f rtl/common/common.f
-f rtl/haz/haz.f
dv/sva/pd_haz_sva.sv
