[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS cmr_pkg.sv cmr_sched_pkg.sv cmr_sched_close_queue.sv cmr_fv_close_queue.sv --top cmr_fv_close_queue
prep -top cmr_fv_close_queue

[files]
rtl/common/cmr_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/sched/cmr_sched_close_queue.sv
formal/cmr_fv_close_queue.sv
