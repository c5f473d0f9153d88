dv/tb/cmr_tb_pkg.sv
-f rtl/scl/scl.f
dv/cover/cmr_scl_cover.sv
dv/cover/cmr_scl_uci_cover.sv
dv/unit/scl/tb_scl.sv
dv/sva/cmr_path_sorter_sva.sv
dv/sva/cmr_scl_progress_pkg.sv
dv/sva/cmr_scl_progress_track.sv
dv/sva/cmr_scl_progress_sva.sv
dv/sva/cmr_scl_progress_inv_sva.sv
dv/sva/cmr_scl_tracker_sva.sv
