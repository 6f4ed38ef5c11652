rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
-f rtl/bcr_eq_fir.f
dv/eq/unit/fir/tb_fir.sv
formal/eq_fir/eq_fir_sva.sv
formal/eq_fir/eq_fir_bind.sv
