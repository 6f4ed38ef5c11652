-f rtl/bcr_eq_m4.f
-f dv/models/models.f
-f dv/eq/top/bench.f
