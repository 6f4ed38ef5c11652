rtl/bcr_eq_fir_pkg.sv
rtl/bcr_eq_fir_lane.sv
rtl/bcr_eq_fir.sv
