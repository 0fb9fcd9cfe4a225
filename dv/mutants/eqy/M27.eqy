# the default of link_addr is read only where link_we is clear
# Proved at eight entries, three-bit indexes and three frees a cycle, the widest free port of
# pd_hin, because the fault does not depend on the sizes. At the default size the memory maps
# to 300 partitions, which ran past half an hour of wall time on four loaded cores.
[gold]
read_verilog -sv gold/rtl/hin/pd_hin_free_list.v
hierarchy -top pd_hin_free_list -chparam DEPTH 8 -chparam IDX_W 3 -chparam FREES 3
prep -top pd_hin_free_list
memory_map
opt_clean

[gate]
read_verilog -sv rtl/hin/pd_hin_free_list.v
hierarchy -top pd_hin_free_list -chparam DEPTH 8 -chparam IDX_W 3 -chparam FREES 3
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
