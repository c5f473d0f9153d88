rtl/common/cmr_pkg.sv
rtl/scl/cmr_scl_pkg.sv
rtl/models/fakeregfile_32x46.sv
rtl/common/cmr_ram_1r1w.sv
rtl/scl/cmr_path_sorter.sv
rtl/scl/cmr_crc_tracker.sv
rtl/scl/cmr_scl_pe_array.sv
rtl/scl/cmr_scl_llr_mem.sv
rtl/scl/cmr_scl_psum.sv
rtl/scl/cmr_scl_node.sv
rtl/scl/cmr_scl_info.sv
rtl/scl/cmr_scl_ctrl.sv
rtl/scl/cmr_scl_core.sv
