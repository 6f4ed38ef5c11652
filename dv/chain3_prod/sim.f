// the production build of the three blocks
+define+BCR_CHAIN_TR
-f rtl/bcr.f
rtl/bcr_eq_pkg.sv
-f rtl/bcr_eq_ingress.f
-f rtl/bcr_eq_foe.f
-f rtl/bcr_eq_cov.f
-f rtl/bcr_eq_gj.f
-f rtl/bcr_eq_solve.f
-f rtl/bcr_eq_fir.f
-f rtl/bcr_eq_regs.f
rtl/bcr_eq_top.sv
-f dv/chain3/tr.f
-f dv/models/models.f
-f dv/chain/bench.f
dv/chain3/tb_tr_stage.sv
