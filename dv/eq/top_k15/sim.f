-f rtl/bcr_eq_k15.f
-f dv/models/models.f
-f dv/eq/top/bench.f
