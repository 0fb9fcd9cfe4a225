rtl/dec/pd_dec_div3.v
rtl/dec/pd_dec_ways.v
rtl/dec/pd_dec.v
rtl/dec/pd_dec_rev.v
