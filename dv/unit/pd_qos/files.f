-f rtl/common/common.f
-f rtl/qos/qos.f
dv/sva/pd_qos_sva.sv
dv/sva/pd_qos_arb_fv_sva.sv
dv/sva/pd_qos_dwrr_fv_sva.sv
