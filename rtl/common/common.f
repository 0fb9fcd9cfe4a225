+incdir+rtl/include
rtl/common/pd_ram_1p.v
rtl/common/pd_ram_1r1w.v
rtl/common/pd_rst_sync.v
rtl/common/pd_fifo.v
