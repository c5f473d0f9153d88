+define+CMR_TB_UCI_EN
-f dv/perf/tb.f
