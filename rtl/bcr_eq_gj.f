rtl/bcr_eq_gj.sv
rtl/bcr_eq_taps.sv
