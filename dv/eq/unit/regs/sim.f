rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_apb_front.sv
-f rtl/bcr_eq_regs.f
dv/eq/unit/regs/tb_regs.sv
