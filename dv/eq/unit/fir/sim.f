rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
-f rtl/bcr_eq_fir.f
dv/eq/unit/fir/tb_fir.sv
