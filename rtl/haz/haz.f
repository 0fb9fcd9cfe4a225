+incdir+rtl/include
+incdir+rtl/haz
rtl/haz/pd_haz_tbl.v
rtl/haz/pd_haz_park.v
rtl/haz/pd_haz.v
