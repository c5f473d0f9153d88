rtl/common/cmr_pkg.sv
rtl/scl/cmr_scl_pkg.sv
rtl/scl/cmr_scl_psum.sv
rtl/scl/cmr_scl_info.sv
syn/copy/cmr_scl_psum_no_copy.sv
syn/copy/cmr_scl_info_no_copy.sv
