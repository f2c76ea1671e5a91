-f rtl/zm_base.f
rtl/sched/zm_sched_dl_merge.sv
rtl/if/zm_stream_checker.sv
dv/tb/sched/tb_sched_dl_merge.sv
