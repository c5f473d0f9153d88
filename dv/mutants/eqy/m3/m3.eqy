[gold]
read_slang rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/scl/cmr_scl_ctrl.sv dv/mutants/eqy/m3/m3_env.sv --top m3_env
prep -top m3_env
flatten

[gate]
read_slang rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv build/eqy/m3/mutant/cmr_scl_ctrl.sv dv/mutants/eqy/m3/m3_env.sv --top m3_env
prep -top m3_env
flatten

[match *]
gold-match rst_done
gold-match u_ctrl.state_r
gold-match u_ctrl.fetch_idx_r
gold-match u_ctrl.fetch_age_r
gold-match u_ctrl.node_r
gold-match u_ctrl.nodes_left_r
gold-match u_ctrl.parent_r
gold-match u_ctrl.is_g_r
gold-match u_ctrl.beat_r
gold-match u_ctrl.gap_r
gold-match u_ctrl.drain_r
gold-match u_ctrl.released_r
gold-match u_ctrl.abort_r
gold-match u_ctrl.o_llr_release
gold-nomatch u_ctrl.*
gold-nomatch job
gold-nomatch start_kind
gold-nomatch start_stage
gold-nomatch early_term
gold-nomatch step

[partition *]
merge *

[strategy sby]
use sby
depth 6
engine abc pdr
