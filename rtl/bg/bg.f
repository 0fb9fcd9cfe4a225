+incdir+rtl/include
rtl/bg/pd_bg_san.v
rtl/bg/pd_bg.v
