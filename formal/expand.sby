[tasks]
desc2
desc1

[options]
mode prove

[engines]
abc pdr

[script]
desc2: read_slang -D SYNTHESIS -G LIST_LEN=4 -G DESC_LEN=2 cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_expand.sv cmr_fv_expand.sv --top cmr_fv_expand
desc1: read_slang -D SYNTHESIS -G LIST_LEN=4 -G DESC_LEN=1 cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_expand.sv cmr_fv_expand.sv --top cmr_fv_expand
prep -top cmr_fv_expand

[files]
rtl/common/cmr_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/sched/cmr_sched_expand.sv
formal/cmr_fv_expand.sv
formal/cmr_fv_expand_env.svh
