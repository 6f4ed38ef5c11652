-f rtl/bcr_eq_t256.f
-f dv/models/models.f
-f dv/eq/top/bench.f
