# Bounded only. On a first version of the harness, with fewer properties, the
# property-directed engine had decided 4 outputs after ten minutes. With one
# descriptor and G up to 3 a walk takes at most 5 cycles and its list is final
# 8 cycles after the open. In 20 cycles from reset we get two whole walks at
# G = 3 and more at smaller G, the second opened while the first still drains
# stage 2, and the reopening of a context that holds a final list.
[tasks]
bmc

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G LIST_LEN=4 -G DESC_LEN=1 cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_uci.sv cmr_sched_expand.sv cmr_fv_expand_uci.sv --top cmr_fv_expand_uci
prep -top cmr_fv_expand_uci

[files]
rtl/common/cmr_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/sched/cmr_sched_uci.sv
rtl/sched/cmr_sched_expand.sv
formal/cmr_fv_expand_uci.sv
formal/cmr_fv_expand_env.svh
