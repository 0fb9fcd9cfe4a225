+incdir+rtl/include
rtl/common/pd_ram_1r1w.v
rtl/common/pd_fifo.v
rtl/bg/pd_bg_san.v
rtl/bg/pd_bg_scrub.v
rtl/bg/pd_bg.v
dv/unit/pd_bg/log_model.sv
dv/sva/pd_bg_sva.sv
dv/sva/pd_fifo_fv_sva.sv
