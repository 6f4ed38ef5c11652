rtl/bcr_tr_regs.sv
