+define+CMR_TB_UCI_EN
-f dv/perf/tb.f
dv/tb/cmr_tb_rate_probe.sv
