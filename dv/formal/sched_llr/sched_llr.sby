# ============================================================================
# sched_llr.sby : zm_sched LLR stream stage, unbounded proof
# ============================================================================

[tasks]
stream

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top zm_sched_llr_formal zm_pkg.sv zm_stream_if.sv zm_sched_pkg.sv zm_sched_llr.sv zm_sched_llr_formal.sv
prep -top zm_sched_llr_formal

[files]
zm_pkg.sv build/formal/packages/zm_pkg_llr.sv
rtl/if/zm_stream_if.sv
rtl/sched/zm_sched_pkg.sv
rtl/sched/zm_sched_llr.sv
dv/formal/sched_llr/zm_sched_llr_formal.sv
