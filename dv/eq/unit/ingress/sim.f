-f dv/models/models.f
rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
-f rtl/bcr_eq_ingress.f
dv/eq/unit/ingress/tb.sv
formal/eq_ingress/eq_ingress_sva.sv
formal/eq_ingress/eq_ingress_bind.sv
