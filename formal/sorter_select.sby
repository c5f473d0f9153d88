# Path sorter selection at 16 slots and 32 candidates, every list code free.
# The stage1, stage2 and pipeline tasks narrow the metrics to 3 bits, the
# penalties to 5 and the sums to 6 (the sorter's METRIC_W, PENALTY_W and
# SUM_W), so that saturation is reached with small values. The _full tasks run
# at the widths of the package. The second stage at those widths as one task
# had not ended after 13 minutes, so norm_full proves the normalization of each
# candidate alone, against the sorter's best metric cut to a free value, and
# stage2_full assumes it. Every task is a k-induction of depth 2. The stage
# tasks hold in every state, and the pipeline tasks assume both of them.
[tasks]
stage1
stage2
pipeline
stage1_full
norm_full
stage2_full
pipeline_full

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
norm_full: read_slang -D SYNTHESIS -D SORTER_CHECK_NORM cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal
stage2_full: read_slang -D SYNTHESIS -D SORTER_CHECK_STAGE2 -D SORTER_ASSUME_NORM cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal
pipeline_full: read_slang -D SYNTHESIS -D SORTER_CHECK_PIPELINE cmr_pkg.sv cmr_path_sorter.sv sorter_select.sv --top cmr_sorter_formal
prep -flatten -top cmr_sorter_formal
norm_full: cutpoint w:u_dut.best
norm_full: opt_clean

[files]
rtl/common/cmr_pkg.sv
rtl/scl/cmr_path_sorter.sv
formal/sorter_select.sv
