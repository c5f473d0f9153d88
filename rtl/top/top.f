rtl/common/cmr_pkg.sv
rtl/common/cmr_pbch_pkg.sv
rtl/common/cmr_pbch_chip_pkg.sv
rtl/common/cmr_const_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/scl/cmr_scl_pkg.sv
rtl/screen/cmr_screen_pkg.sv
-f rtl/common/ram.f
rtl/common/cmr_fifo.sv
rtl/regs/cmr_regs.sv
rtl/sched/cmr_sched_slots.sv
rtl/sched/cmr_sched_uci.sv
rtl/sched/cmr_sched_expand.sv
rtl/sched/cmr_sched_seq.sv
rtl/sched/cmr_sched_close_queue.sv
rtl/sched/cmr_sched.sv
rtl/softbit/cmr_softbit_input.sv
rtl/softbit/cmr_softbit_reader.sv
rtl/softbit/cmr_softbit_buf.sv
rtl/rate/cmr_rate_gold.sv
rtl/rate/cmr_rate_llr_buf.sv
rtl/rate/cmr_rate_triangle.sv
rtl/rate/cmr_rate_staging.sv
rtl/rate/cmr_rate_recovery.sv
rtl/code/cmr_code_info_scan.sv
rtl/code/cmr_code_tree.sv
rtl/code/cmr_code_node_emit.sv
rtl/code/cmr_code_crc_table.sv
rtl/code/cmr_code_pc_table.sv
rtl/code/cmr_code_pbch.sv
rtl/code/cmr_code_constructor.sv
rtl/screen/cmr_screen_pe.sv
rtl/screen/cmr_screen_llr_mem.sv
rtl/screen/cmr_screen_psum.sv
rtl/screen/cmr_screen_leaf.sv
rtl/screen/cmr_screen_walk.sv
rtl/screen/cmr_screen.sv
rtl/scl/cmr_path_sorter.sv
rtl/scl/cmr_crc_tracker.sv
rtl/scl/cmr_scl_pe_array.sv
rtl/scl/cmr_scl_llr_mem.sv
rtl/scl/cmr_scl_psum.sv
rtl/scl/cmr_scl_node.sv
rtl/scl/cmr_scl_info.sv
rtl/scl/cmr_scl_ctrl.sv
rtl/scl/cmr_scl_core.sv
rtl/result/cmr_result_extract.sv
rtl/result/cmr_result.sv
rtl/top/cmr_top.sv
