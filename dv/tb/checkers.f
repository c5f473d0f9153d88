dv/cover/cmr_regs_ports_cover.sv
dv/cover/cmr_softbit_ports_cover.sv
dv/cover/cmr_scl_cover.sv
dv/cover/cmr_regs_cover.sv
dv/cover/cmr_sched_cover.sv
dv/cover/cmr_sched_screen_cover.sv
dv/cover/cmr_softbit_cover.sv
dv/cover/cmr_rate_cover.sv
dv/cover/cmr_result_cover.sv
dv/cover/cmr_top_cover.sv
dv/cover/cmr_sched_uci_cover.sv
dv/cover/cmr_rate_uci_cover.sv
dv/cover/cmr_rate_staging_cover.sv
dv/cover/cmr_scl_uci_cover.sv
dv/cover/cmr_regs_uci_cover.sv
dv/sva/cmr_path_sorter_sva.sv
dv/sva/cmr_scl_progress_pkg.sv
dv/sva/cmr_scl_progress_track.sv
dv/sva/cmr_scl_progress_sva.sv
dv/sva/cmr_scl_progress_inv_sva.sv
dv/sva/cmr_regs_sva.sv
dv/sva/cmr_sched_deadline_track.sv
dv/sva/cmr_sched_prep_track.sv
dv/sva/cmr_sched_sva.sv
dv/sva/cmr_result_sva.sv
dv/sva/cmr_top_sva.sv
dv/sva/cmr_scl_tracker_sva.sv
