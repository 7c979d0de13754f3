-f rtl/dln_large.f
-f dv/top/bench.f
