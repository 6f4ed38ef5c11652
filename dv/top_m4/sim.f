-f rtl/bcr_m4.f
-f dv/top/bench.f
