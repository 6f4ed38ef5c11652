// Bursa-EQ, production build; paths are relative to the repository root

// packages
rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_eq_pkg.sv

// memory wrappers
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv

// modules shared with Bursa-CR
rtl/bcr_cordic.sv
rtl/bcr_side_pipe.sv
rtl/bcr_apb_front.sv
rtl/bcr_build_checks.sv
rtl/bcr_delay_line.sv
rtl/bcr_framer.sv
rtl/bcr_burst_front.sv
rtl/bcr_nco_phase.sv
rtl/bcr_nco_lut.sv
rtl/bcr_xcorr_pkg.sv
rtl/bcr_solve_pkg.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_solve_dot.sv
rtl/bcr_solve_pass.sv

// units, each list with its own helper modules first
-f rtl/bcr_eq_ingress.f
-f rtl/bcr_eq_foe.f
-f rtl/bcr_eq_cov.f
-f rtl/bcr_eq_gj.f
-f rtl/bcr_eq_solve.f
-f rtl/bcr_eq_fir.f
-f rtl/bcr_eq_regs.f

// top
rtl/bcr_eq_top.sv
