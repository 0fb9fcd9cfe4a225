-f rtl/common/common.f
-f rtl/rsp/rsp.f
dv/sva/pd_rsp_sva.sv
