# unused_rsp only collects signals that pd_rsp does not read, so it drives nothing
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/rsp/pd_rsp.v
read_verilog -sv -lib -Igold/rtl/include gold/rtl/rsp/pd_rsp_rbuf.v gold/rtl/rsp/pd_rsp_ndc.v
prep -top pd_rsp
opt_clean

[gate]
read_verilog -sv -Irtl/include rtl/rsp/pd_rsp.v
read_verilog -sv -lib -Irtl/include rtl/rsp/pd_rsp_rbuf.v rtl/rsp/pd_rsp_ndc.v
prep -top pd_rsp
opt_clean

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
