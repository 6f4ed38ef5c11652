rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_delay_line.sv
-f rtl/bcr_tr_ingress.f
-f dv/models/models.f
dv/tr/unit/ingress/tb.sv
formal/tr_ingress/tr_ingress_sva.sv
formal/tr_ingress/tr_ingress_bind.sv
