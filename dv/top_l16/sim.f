-f rtl/bcr_l16.f
-f dv/top/bench.f
