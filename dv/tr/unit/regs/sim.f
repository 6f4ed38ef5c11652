rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_apb_front.sv
-f rtl/bcr_tr_regs.f
dv/tr/unit/regs/tb.sv
