-f rtl/bcr_n256.f
-f dv/top/bench.f
