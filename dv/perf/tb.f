-f rtl/top/top.f
dv/tb/cmr_tb_apb.sv
dv/tb/cmr_tb_sb_source.sv
dv/tb/cmr_tb_res_sink.sv
dv/tb/cmr_tb_port_checks.sv
dv/tb/tb_top.sv
dv/perf/tb_perf.sv
dv/sva/cmr_path_sorter_sva.sv
dv/sva/cmr_scl_progress_pkg.sv
dv/sva/cmr_scl_progress_sva.sv
