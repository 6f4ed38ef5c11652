rtl/bcr_eq_fir.sv
