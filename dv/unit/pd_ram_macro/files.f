-f rtl/common/asap7/asap7.f
-f rtl/common/common.f
-f dv/models/models.f
dv/unit/pd_ram/pd_ram_bench.sv
dv/unit/pd_ram/tb_pd_ram.sv
