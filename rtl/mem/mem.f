+incdir+rtl/include
rtl/mem/pd_mem_idlist.v
rtl/mem/pd_mem_wpath.v
rtl/mem/pd_mem.v
