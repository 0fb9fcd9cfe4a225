-f rtl/bg/bg.f
dv/sva/pd_bg_sva.sv
