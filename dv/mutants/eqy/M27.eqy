# the default of link_addr is read only where link_we is clear
[gold]
read_verilog -sv gold/rtl/hin/pd_hin_free_list.v
prep -top pd_hin_free_list
memory_map
opt_clean

[gate]
read_verilog -sv rtl/hin/pd_hin_free_list.v
prep -top pd_hin_free_list
memory_map
opt_clean

[match pd_hin_free_list]
gold-nomatch link_*
gate-nomatch link_*

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
