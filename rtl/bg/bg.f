+incdir+rtl/include
rtl/bg/pd_bg_san.v
rtl/bg/pd_bg_scrub.v
rtl/bg/pd_bg_log.v
rtl/bg/pd_bg.v
