+incdir+dv/tb
dv/tb/pd_top_if.sv
dv/tb/pd_tb_pkg.sv
dv/tb/tb_top.sv
