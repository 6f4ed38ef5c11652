// Bursa-TR's own packages and units; the shared ones come from Bursa-CR's list
rtl/bcr_tr_pkg.sv
rtl/bcr_tr_coef_pkg.sv
-f rtl/bcr_tr_ingress.f
-f rtl/bcr_tr_detect.f
-f rtl/bcr_tr_timing.f
-f rtl/bcr_tr_interp.f
-f rtl/bcr_tr_egress.f
-f rtl/bcr_tr_regs.f
rtl/bcr_tr_top.sv
