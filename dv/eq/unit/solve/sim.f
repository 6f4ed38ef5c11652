// the arithmetic modules are stand-ins of this folder
+incdir+dv/eq/unit/solve
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv
-f rtl/bcr_eq_solve.f
dv/eq/unit/solve/standin_gj.sv
dv/eq/unit/solve/standin_taps.sv
-f dv/models/models.f
dv/eq/unit/solve/tb.sv
formal/eq_tags/eq_tags_sva.sv
formal/eq_tags/eq_tags_bind.sv
formal/eq_sched/eq_sched_sva.sv
formal/eq_sched/eq_sched_bind.sv
