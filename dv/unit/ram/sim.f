+incdir+dv/unit/ram
-f dv/models/models.f
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv
dv/unit/ram/ram_1r1w_bench.sv
dv/unit/ram/ram_1p_bench.sv
dv/unit/ram/tb.sv
