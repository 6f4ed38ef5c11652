rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
-f rtl/bcr_tr_detect.f
dv/tr/unit/detect/tb.sv
formal/tr_headroom/corr_sva.sv
formal/tr_headroom/energy_sva.sv
formal/tr_headroom/detect_bind.sv
