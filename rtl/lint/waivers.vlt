`verilator_config
// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// Package constants serve every unit, and a build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/zm_pkg.sv"

// Downlink weight constants serve zm_dlw alone, which a top without the unit leaves unused
lint_off -rule UNUSEDPARAM -file "*rtl/dlw/zm_dlw_pkg.sv"

// Interfaces carry clock and reset for their bound checkers and modports
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/zm_stream_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/zm_stream_if.sv" -match "*'rst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/zm_mem_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/zm_mem_if.sv" -match "*'rst_n'*"

// Inverter leaves the count and busy outputs of its queues and engines open
lint_off -rule PINCONNECTEMPTY -file "*rtl/inv/*"

// Downlink weight unit leaves the tags, zero flags and queue ready of its shared blocks open
lint_off -rule PINCONNECTEMPTY -file "*rtl/dlw/*"

// Scheduler leaves the count outputs of its queues open
lint_off -rule PINCONNECTEMPTY -file "*rtl/sched/*"
