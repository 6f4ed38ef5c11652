-f rtl/bcr_eq_k3.f
-f dv/models/models.f
-f dv/eq/top/bench.f
