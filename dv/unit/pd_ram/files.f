-f rtl/common/common.f
dv/unit/pd_ram/pd_ram_bench.sv
