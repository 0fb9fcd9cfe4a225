-f rtl/common/common.f
-f rtl/dec/dec.f
dv/sva/pd_dec_sva.sv
dv/unit/pd_dec/pd_dec_model.sv
