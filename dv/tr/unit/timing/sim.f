rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv
rtl/bcr_cordic.sv
-f rtl/bcr_tr_timing.f
dv/tr/unit/timing/tb.sv
formal/tr_drift/tr_timing_sva.sv
formal/tr_drift/tr_timing_bind.sv
formal/tr_drift/tr_limit_sva.sv
formal/tr_drift/tr_limit_bind.sv
formal/tr_headroom/window_sva.sv
formal/tr_headroom/window_shadow.sv
formal/tr_headroom/timing_bind.sv
