-f rtl/top/top.f
dv/tb/cmr_tb_apb.sv
dv/tb/cmr_tb_sb_source.sv
dv/tb/cmr_tb_res_sink.sv
dv/tb/cmr_tb_port_checks.sv
dv/tb/tb_top.sv
dv/sva/cmr_regs_sva.sv
dv/sva/cmr_sched_sva.sv
dv/sva/cmr_result_sva.sv
dv/sva/cmr_top_sva.sv
