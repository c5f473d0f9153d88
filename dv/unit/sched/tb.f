dv/tb/cmr_tb_pkg.sv
rtl/common/cmr_pkg.sv
rtl/sched/cmr_sched_pkg.sv
rtl/sched/cmr_sched_slots.sv
rtl/sched/cmr_sched_uci.sv
rtl/sched/cmr_sched_expand.sv
rtl/sched/cmr_sched_seq.sv
rtl/sched/cmr_sched_close_queue.sv
rtl/sched/cmr_sched.sv
dv/unit/sched/tb_sched.sv
dv/cover/cmr_sched_cover.sv
dv/cover/cmr_sched_screen_cover.sv
dv/cover/cmr_sched_uci_cover.sv
dv/sva/cmr_sched_deadline_track.sv
dv/sva/cmr_sched_prep_track.sv
dv/sva/cmr_sched_sva.sv
