`verilator_config
// ============================================================================
// lint.vlt : waivers of the zm_dfe unit lint
// ============================================================================

// zm_dfe takes only the payload types of these packages
lint_off -rule UNUSEDPARAM -file "*rtl/gram/zm_gram_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/inv/zm_inv_pkg.sv"
