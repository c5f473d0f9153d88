-f dv/perf/tb.f
