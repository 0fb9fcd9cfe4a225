rtl/hin/pd_hin_free_list.v
rtl/hin/pd_hin.v
rtl/hin/pd_wds.v
