# ============================================================================
# sched_regions.sby : zm_sched region credits and owners, unbounded proof
# ============================================================================

[tasks]
owners

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top zm_sched_regions_formal zm_pkg.sv zm_ingest_pkg.sv zm_sched_pkg.sv zm_sched_regions.sv zm_sched_regions_formal.sv
prep -top zm_sched_regions_formal

[files]
rtl/zm_pkg.sv
rtl/ingest/zm_ingest_pkg.sv
rtl/sched/zm_sched_pkg.sv
rtl/sched/zm_sched_regions.sv
dv/formal/sched_regions/zm_sched_regions_formal.sv
