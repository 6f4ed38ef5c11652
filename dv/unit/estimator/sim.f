+incdir+dv/unit
rtl/bcr_pkg.sv
rtl/bcr_xcorr_pkg.sv
rtl/bcr_solve_pkg.sv
-f dv/models/models.f
rtl/bcr_ram_1r1w.sv
rtl/bcr_ram_1p.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_xcorr_mac.sv
rtl/bcr_pow4.sv
rtl/bcr_xcorr.sv
rtl/bcr_cordic.sv
rtl/bcr_solve_fifo.sv
rtl/bcr_solve_queue.sv
rtl/bcr_solve_dot.sv
rtl/bcr_solve_pass.sv
rtl/bcr_solve.sv
dv/unit/estimator/tb.sv
