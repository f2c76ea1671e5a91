rtl/sched/zm_sched_dl_checker.sv
