rtl/sched/zm_sched_pkg.sv
rtl/sched/zm_sched_intake.sv
rtl/sched/zm_sched_tables.sv
rtl/sched/zm_sched_regions.sv
rtl/sched/zm_sched_seq.sv
rtl/sched/zm_sched_delta.sv
rtl/sched/zm_sched_fb.sv
rtl/sched/zm_sched_spill.sv
rtl/sched/zm_sched_llr.sv
rtl/sched/zm_sched_out.sv
rtl/sched/zm_sched.sv
