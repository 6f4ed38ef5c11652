rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv
-f rtl/bcr_tr_interp.f
dv/tr/unit/interp/tb.sv
formal/tr_burst/tr_interp_sva.sv
formal/tr_burst/tr_interp_bind.sv
