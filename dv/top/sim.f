-f rtl/bcr.f
-f dv/top/bench.f
