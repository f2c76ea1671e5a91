rtl/sched/zm_sched_checker.sv
rtl/sched/zm_sched_regions_checker.sv
rtl/sched/zm_sched_llr_checker.sv
rtl/sched/zm_sched_spill_checker.sv
