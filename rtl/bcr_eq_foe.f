rtl/bcr_eq_foe_term.sv
rtl/bcr_eq_foe.sv
