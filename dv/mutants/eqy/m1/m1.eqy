[gold]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/scl/cmr_scl_psum.sv dv/mutants/eqy/m1/m1_env.sv --top m1_env --no-proc
hierarchy -top m1_env
# Processes are lowered without proc_prune, which takes most of the front end
# at 16 path slots and gives the same model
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
prep -top m1_env
flatten

[gate]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv build/eqy/m1/mutant/cmr_scl_psum.sv dv/mutants/eqy/m1/m1_env.sv --top m1_env --no-proc
hierarchy -top m1_env
# Processes are lowered without proc_prune, which takes most of the front end
# at 16 path slots and gives the same model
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
prep -top m1_env
flatten

[match *]
gold-nomatch u_psum.*
gold-nomatch size
gold-nomatch next
gold-nomatch legal
gold-nomatch fold_open

[strategy sat]
use sat
depth 1
