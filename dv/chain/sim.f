// both blocks at 16 lanes, because the production build of the two takes over 15 minutes;
// the shared packages and modules come once, from Bursa-CR's list, and the lane count
// define applies to both
-f rtl/bcr_l16.f
rtl/bcr_eq_pkg.sv
-f rtl/bcr_eq_ingress.f
-f rtl/bcr_eq_foe.f
-f rtl/bcr_eq_cov.f
-f rtl/bcr_eq_gj.f
-f rtl/bcr_eq_solve.f
-f rtl/bcr_eq_fir.f
-f rtl/bcr_eq_regs.f
rtl/bcr_eq_top.sv
-f dv/models/models.f
-f dv/chain/bench.f
