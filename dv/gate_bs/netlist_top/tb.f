+define+CMR_TB_UCI_EN
+define+CMR_TB_NETLIST
-f build/pnr_UCI_EN1/gate/netlist.f
dv/tb/cmr_tb_probe_pkg.sv
dv/tb/cmr_tb_apb.sv
dv/tb/cmr_tb_sb_source.sv
dv/tb/cmr_tb_res_sink.sv
dv/tb/cmr_tb_port_checks.sv
dv/tb/cmr_tb_invariants.sv
dv/tb/cmr_tb_reset_watch.sv
dv/tb/cmr_tb_cover.sv
dv/tb/cmr_tb_uci_cover.sv
dv/tb/cmr_tb_screen_cover.sv
dv/tb/tb_top.sv
