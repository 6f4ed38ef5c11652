rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
-f rtl/bcr_eq_gj.f
dv/eq/unit/taps/tb.sv
