// the three blocks at 16 lanes, Bursa-TR with W_MAX 32 and D 32
+define+BCR_TR_W_MAX=32
+define+BCR_TR_D=32
+define+BCR_CHAIN_TR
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
-f dv/chain3/tr.f
-f dv/models/models.f
-f dv/chain/bench.f
dv/chain3/tb_tr_stage.sv
