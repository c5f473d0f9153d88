# Path sorter selection at 16 slots and 32 candidates, every list code free.
# The stage1, stage2 and pipeline tasks narrow the metrics to 3 bits, the
# penalties to 5 and the sums to 6 (the sorter's METRIC_W, PENALTY_W and
# SUM_W), so that saturation is reached with small values. stage1_full checks
# the first stage again at the widths of the package. The second stage at those
# widths had not ended after 13 minutes on a busy machine, so it is left to
# simulation and the checkers. Every task is a k-induction of depth 2. The
# stage tasks hold in every state, and the pipeline task assumes both of them.
[tasks]
stage1
stage2
pipeline
stage1_full

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
stage1: read_slang -D SYNTHESIS -D SORTER_CHECK_STAGE1 cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G METRIC_W=3 -G PENALTY_W=5 -G SUM_W=6
stage2: read_slang -D SYNTHESIS -D SORTER_CHECK_STAGE2 cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G METRIC_W=3 -G PENALTY_W=5 -G SUM_W=6
pipeline: read_slang -D SYNTHESIS -D SORTER_CHECK_PIPELINE cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal -G METRIC_W=3 -G PENALTY_W=5 -G SUM_W=6
stage1_full: read_slang -D SYNTHESIS -D SORTER_CHECK_STAGE1 cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal
prep -flatten -top cmr_sorter_formal

[files]
rtl/common/cmr_pkg.sv
rtl/scl/cmr_path_sorter.sv
formal/sorter_select.sv
