rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_eq_gj_recip.sv
dv/eq/unit/gj/recip/tb.sv
