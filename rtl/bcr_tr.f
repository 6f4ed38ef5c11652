// Bursa-TR, production build; paths are relative to the repository root

// packages
rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv

// memory wrappers
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv

// modules shared with the other blocks
rtl/bcr_cordic.sv
rtl/bcr_delay_line.sv
rtl/bcr_apb_front.sv

// units, each list with its own helper modules first
-f rtl/bcr_tr_ingress.f
-f rtl/bcr_tr_detect.f
-f rtl/bcr_tr_timing.f
-f rtl/bcr_tr_interp.f
-f rtl/bcr_tr_egress.f
-f rtl/bcr_tr_regs.f

// top
rtl/bcr_tr_top.sv
