-f rtl/common/common.f
-f rtl/mem/mem.f
dv/sva/pd_mem_sva.sv
