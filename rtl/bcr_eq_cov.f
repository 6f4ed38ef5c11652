rtl/bcr_eq_cov_dot.sv
rtl/bcr_eq_cov_target.sv
rtl/bcr_eq_cov.sv
