-f dv/perf_bs/tb.f
