# ============================================================================
# M28.eqy : equivalence of mutant M28 of zm_dfe_weights
# ============================================================================

[gold]
read_slang --allow-toplevel-iface-ports --top zm_dfe_weights rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_fifo.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/inv/zm_inv_pkg.sv rtl/dfe/zm_dfe_pkg.sv rtl/dfe/zm_dfe_log_table.sv rtl/dfe/zm_dfe_gap.sv rtl/dfe/zm_dfe_weights.sv
prep -top zm_dfe_weights
memory_map -rom-only
flatten

[gate]
read_slang --allow-toplevel-iface-ports --top zm_dfe_weights rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_fifo.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/inv/zm_inv_pkg.sv rtl/dfe/zm_dfe_pkg.sv rtl/dfe/zm_dfe_log_table.sv rtl/dfe/zm_dfe_gap.sv build/mutants/M28/zm_dfe_weights.sv
prep -top zm_dfe_weights
memory_map -rom-only
flatten

# The job registers and their load flag are left unmatched, so that one
# partition holds both copies and the proof follows them over time
[match *]
gold-nomatch job0_q
gold-nomatch job_row0_q*
gold-nomatch job_active0_q
gold-nomatch scale0_q*
gold-nomatch gap_sum0_q*
gold-nomatch nu_sum0_q*
gold-nomatch granules0_q*

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
