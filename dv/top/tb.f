-f rtl/top/top.f
-f dv/tb/checkers.f
dv/tb/cmr_tb_probe_pkg.sv
dv/tb/cmr_tb_read_probe.sv
dv/tb/cmr_tb_half_probe.sv
dv/tb/cmr_tb_rate_probe.sv
dv/tb/cmr_tb_core_probe.sv
dv/tb/cmr_tb_verdict_probe.sv
dv/tb/cmr_tb_screen_probe.sv
dv/tb/cmr_tb_apb.sv
dv/tb/cmr_tb_sb_source.sv
dv/tb/cmr_tb_res_sink.sv
dv/tb/cmr_tb_port_checks.sv
dv/tb/cmr_tb_invariants.sv
dv/tb/cmr_tb_decode_tap.sv
dv/tb/cmr_tb_reset_watch.sv
dv/tb/cmr_tb_cover.sv
dv/tb/cmr_tb_uci_cover.sv
dv/tb/cmr_tb_screen_cover.sv
dv/tb/tb_top.sv
