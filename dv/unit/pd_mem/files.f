-f rtl/common/common.f
-f rtl/mem/mem.f
dv/sva/pd_mem_sva.sv
dv/sva/pd_fifo_fv_sva.sv
dv/sva/pd_mem_idlist_fv_sva.sv
