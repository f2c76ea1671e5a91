`verilator_config
// ============================================================================
// waivers.vlt : lint waivers of the bus-functional models
// ============================================================================

// Model state is updated in place inside clocked processes, as a behavioural model should
lint_off -rule BLKSEQ -file "*dv/bfm/*"

// The stream source starts with tvalid low before its first clock edge
lint_off -rule PROCASSINIT -file "*dv/bfm/zm_axis_source.sv" -match "*tvalid*"
