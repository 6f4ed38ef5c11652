rtl/bcr_eq_foe.sv
