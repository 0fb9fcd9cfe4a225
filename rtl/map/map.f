+incdir+rtl/include
rtl/map/pd_map_host.v
rtl/map/pd_map.v
