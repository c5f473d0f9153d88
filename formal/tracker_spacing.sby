[options]
mode prove
depth 8

[engines]
# The harness's lemmas make the assertions inductive, so induction closes in a
# few steps and takes the same path whatever the load
smtbmc yices

[script]
read_slang -D SYNTHESIS cmr_pkg.sv cmr_scl_pkg.sv fakeregfile_32x46.sv cmr_ram_1r1w.sv cmr_path_sorter.sv cmr_crc_tracker.sv cmr_scl_pe_array.sv cmr_scl_llr_mem.sv cmr_scl_psum.sv cmr_scl_node.sv cmr_scl_info.sv cmr_scl_ctrl.sv cmr_scl_core.sv tracker_spacing.sv --top cmr_tracker_spacing_fv --unroll-limit=100000 --blackboxed-module cmr_scl_llr_mem --blackboxed-module cmr_scl_psum --blackboxed-module cmr_scl_pe_array --blackboxed-module cmr_crc_tracker --no-proc
hierarchy -top cmr_tracker_spacing_fv
# Processes are lowered without proc_prune, which took three fifths of the
# front end and gives the same proof model
proc_clean
proc_rmdead
proc_init
proc_arst
proc_rom
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
opt_expr -keepdc
flatten
memory_collect
cutpoint -blackbox
opt_clean
prep -top cmr_tracker_spacing_fv
memory_map
opt_clean

[files]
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
formal/tracker_spacing.sv
