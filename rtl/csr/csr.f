+incdir+rtl/include
rtl/csr/pd_csr_qos.v
rtl/csr/pd_csr_perr.v
rtl/csr/pd_csr.v
rtl/csr/pd_rcfg_dchk.v
rtl/csr/pd_rcfg_dmov.v
rtl/csr/pd_rcfg_epoch.v
rtl/csr/pd_rcfg_cmd.v
rtl/csr/pd_rcfg.v
