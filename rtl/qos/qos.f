rtl/qos/pd_qos_buf.v
rtl/qos/pd_qos_bg_buf.v
rtl/qos/pd_qos_gcra.v
rtl/qos/pd_qos_guar.v
rtl/qos/pd_qos_cnt.v
rtl/qos/pd_qos_arb.v
rtl/qos/pd_qos_dwrr.v
rtl/qos/pd_qos_regulators.v
rtl/qos/pd_qos_grant.v
rtl/qos/pd_qos.v
