rtl/tel/pd_tel_hot.v
rtl/tel/pd_tel_row.v
rtl/tel/pd_tel_cm.v
rtl/tel/pd_tel_host.v
rtl/tel/pd_tel.v
