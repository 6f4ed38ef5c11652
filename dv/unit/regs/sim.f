+incdir+dv/unit
rtl/bcr_pkg.sv
rtl/bcr_regs.sv
dv/unit/regs/tb.sv
