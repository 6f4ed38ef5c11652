rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
-f rtl/bcr_tr_egress.f
dv/tr/unit/egress/tb.sv
formal/tr_burst/tr_egress_sva.sv
formal/tr_burst/tr_egress_bind.sv
