rtl/sched/zm_sched_dl_owed.sv
rtl/sched/zm_sched_dl_match.sv
rtl/sched/zm_sched_dl.sv
rtl/sched/zm_sched_dl_merge.sv
