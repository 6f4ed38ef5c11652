rtl/bcr_eq_regs.sv
