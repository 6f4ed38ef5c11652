+incdir+dv/unit
rtl/bcr_pkg.sv
-f dv/models/models.f
rtl/bcr_ram_1r1w.sv
rtl/bcr_egress_slots.sv
rtl/bcr_egress.sv
dv/unit/egress/tb.sv
