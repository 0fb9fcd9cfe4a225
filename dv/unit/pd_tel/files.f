-f rtl/common/common.f
-f rtl/tel/tel.f
dv/sva/pd_tel_sva.sv
