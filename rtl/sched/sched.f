rtl/sched/gsk_sched_pkg.sv
rtl/sched/gsk_sched_release.sv
rtl/sched/gsk_sched_jobs.sv
rtl/sched/gsk_sched_cands.sv
rtl/sched/gsk_sched_slots.sv
rtl/sched/gsk_sched_dispatch.sv
rtl/sched/gsk_sched.sv
