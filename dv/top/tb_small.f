-f rtl/dln_small.f
-f dv/top/bench.f
