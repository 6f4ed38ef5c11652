-f rtl/bcr_eq.f
-f dv/models/models.f
-f dv/eq/top/bench.f
