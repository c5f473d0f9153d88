rtl/common/cmr_pkg.sv
rtl/screen/cmr_screen_pkg.sv
rtl/screen/cmr_screen_pe.sv
rtl/screen/cmr_screen_llr_mem.sv
rtl/screen/cmr_screen_psum.sv
rtl/screen/cmr_screen_leaf.sv
rtl/screen/cmr_screen_walk.sv
rtl/screen/cmr_screen.sv
