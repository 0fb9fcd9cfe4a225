-f rtl/common/common.f
rtl/bg/pd_bg_log.v
dv/sva/pd_bg_log_sva.sv
dv/sva/pd_fifo_fv_sva.sv
