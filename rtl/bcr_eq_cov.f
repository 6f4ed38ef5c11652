rtl/bcr_eq_cov.sv
