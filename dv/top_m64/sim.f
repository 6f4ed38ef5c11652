-f rtl/bcr_m64.f
-f dv/top/bench.f
