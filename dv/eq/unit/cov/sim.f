+incdir+dv/unit
rtl/bcr_pkg.sv
rtl/bcr_sincos_pkg.sv
rtl/bcr_eq_pkg.sv
rtl/bcr_xcorr_pkg.sv
rtl/bcr_xcorr_csa.sv
rtl/bcr_xcorr_acc.sv
rtl/bcr_nco_phase.sv
rtl/bcr_nco_lut.sv
-f rtl/bcr_eq_cov.f
dv/eq/unit/cov/tb.sv
formal/eq_headroom/acc_sva.sv
formal/eq_headroom/cov_bind.sv
