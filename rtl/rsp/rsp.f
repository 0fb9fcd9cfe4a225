+incdir+rtl/include
rtl/rsp/pd_rsp_rbuf.v
rtl/rsp/pd_rsp_ndc.v
rtl/rsp/pd_rsp.v
