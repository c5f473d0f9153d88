# The partial-sum unit, with the lint sink and its logic removed in both
# designs, compared at its ports and slot registers in one partition
[gold]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/scl/cmr_scl_psum.sv --top cmr_scl_psum --no-proc
hierarchy -top cmr_scl_psum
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
prep -top cmr_scl_psum
opt_clean -purge

[gate]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv build/eqy/m48/mutant/cmr_scl_psum.sv --top cmr_scl_psum --no-proc
hierarchy -top cmr_scl_psum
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
prep -top cmr_scl_psum
opt_clean -purge

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match ps_r

[partition *]
merge *

[strategy sby]
use sby
depth 1
xprop off
engine abc pdr
