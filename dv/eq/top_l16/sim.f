-f rtl/bcr_eq_l16.f
-f dv/models/models.f
-f dv/eq/top/bench.f
