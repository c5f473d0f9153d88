[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 18

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang -D SYNTHESIS -G LIST_LEN=4 -G DESC_LEN=2 cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_slots.sv cmr_fv_expand_model.sv cmr_sched_seq.sv cmr_sched_close_queue.sv cmr_sched.sv cmr_sched_deadline_track.sv cmr_sched_prep_track.sv cmr_fv_sched.sv --top cmr_fv_sched
bmc: read_slang -D SYNTHESIS -G LIST_LEN=4 -G DESC_LEN=1 cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_slots.sv cmr_fv_expand_model.sv cmr_sched_seq.sv cmr_sched_close_queue.sv cmr_sched.sv cmr_sched_deadline_track.sv cmr_sched_prep_track.sv cmr_fv_sched.sv --top cmr_fv_sched
prep -top cmr_fv_sched
prove: chformal -assert -remove c:f_prep_list c:f_core_list c:f_abort_token c:f_close_slot c:f_expand_bank c:f_summary_count c:f_core_start c:f_drop_owner c:f_overrun_entry c:f_summary_taken
bmc: chformal -assert -remove c:f_snapshot_list_0 c:f_snapshot_list_1 c:f_abort_flag c:f_accept_idle c:f_busy c:f_cc_held c:f_cc_owner c:f_close_job_order c:f_core_order c:f_llr_held c:f_llr_owner c:f_overrun_first c:f_prep_fill c:f_prep_not_aborted c:f_reopen c:f_snapshot_0 c:f_snapshot_1

[files]
rtl/common/cmr_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/sched/cmr_sched_slots.sv
formal/cmr_fv_expand_model.sv
rtl/sched/cmr_sched_seq.sv
rtl/sched/cmr_sched_close_queue.sv
rtl/sched/cmr_sched.sv
dv/sva/cmr_sched_deadline_track.sv
dv/sva/cmr_sched_prep_track.sv
formal/cmr_fv_sched.sv
