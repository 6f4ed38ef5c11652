rtl/bcr_eq_gj_row.sv
rtl/bcr_eq_gj_recip.sv
rtl/bcr_eq_gj.sv
rtl/bcr_eq_taps.sv
