+incdir+rtl/include
-f rtl/common/common.f
-f rtl/hin/hin.f
-f rtl/dec/dec.f
-f rtl/map/map.f
-f rtl/csr/csr.f
-f rtl/qos/qos.f
-f rtl/haz/haz.f
-f rtl/sf/sf.f
-f rtl/mem/mem.f
-f rtl/rsp/rsp.f
-f rtl/bg/bg.f
-f rtl/tel/tel.f
rtl/top/pd_top.v
