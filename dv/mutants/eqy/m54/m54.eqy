[gold]
read_slang -Wno-error=range-oob --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/scl/cmr_scl_node.sv dv/mutants/eqy/m54/m54_env.sv --top m54_env --no-proc
hierarchy -top m54_env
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
prep -top m54_env
flatten

[gate]
# The mutant selects index[5:0] of a 5-bit index, which slang rejects unless
# the range error is lowered to a warning
read_slang -Wno-error=range-oob --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv build/eqy/m54/mutant/cmr_scl_node.sv dv/mutants/eqy/m54/m54_env.sv --top m54_env --no-proc
hierarchy -top m54_env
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
prep -top m54_env
flatten

[match *]
# Round control stays inside the partitions, so that the bound on round_r
# is found from reset
gold-nomatch rst_done
gold-nomatch u_node.busy_r
gold-nomatch u_node.kind_r
gold-nomatch u_node.rounds_r
gold-nomatch u_node.round_r
gold-nomatch u_node.last_round_r
gold-nomatch u_node.round_wait_r
gold-nomatch u_node.first_ready_r

[strategy sby]
use sby
depth 6
engine abc pdr
