rtl/bcr_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_xcorr_pkg.sv
rtl/bcr_solve_pkg.sv
rtl/bcr_ram_1r1w.sv
rtl/bcr_cordic.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_solve_dot.sv
rtl/bcr_solve_pass.sv
-f rtl/bcr_eq_foe.f
-f dv/models/models.f
dv/eq/unit/foe/tb.sv
formal/eq_headroom/acc_sva.sv
formal/eq_headroom/foe_bind.sv
