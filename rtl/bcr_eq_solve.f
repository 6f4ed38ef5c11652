rtl/bcr_eq_sched.sv
rtl/bcr_eq_table.sv
rtl/bcr_eq_solve.sv
