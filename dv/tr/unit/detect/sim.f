rtl/bcr_pkg.sv
rtl/bcr_tr_pkg.sv
-f rtl/bcr_tr_detect.f
dv/tr/unit/detect/tb.sv
