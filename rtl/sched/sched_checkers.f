rtl/sched/zm_sched_checker.sv
