# ============================================================================
# M46.eqy : equivalence of mutant M46 of zm_dft_slot
# ============================================================================

# Slot stage 0, which has no build parameter
[gold]
read_slang --top zm_dft_slot rtl/zm_pkg.sv rtl/dft/zm_dft_pkg.sv rtl/dft/zm_dft_table_pkg.sv rtl/dft/zm_dft_delay.sv rtl/dft/zm_dft_cmul.sv rtl/dft/zm_dft_twiddle.sv rtl/dft/zm_dft_slot.sv
prep -top zm_dft_slot
memory_map
flatten

[gate]
read_slang --top zm_dft_slot rtl/zm_pkg.sv rtl/dft/zm_dft_pkg.sv rtl/dft/zm_dft_table_pkg.sv rtl/dft/zm_dft_delay.sv rtl/dft/zm_dft_cmul.sv rtl/dft/zm_dft_twiddle.sv build/mutants/M46/zm_dft_slot.sv
prep -top zm_dft_slot
memory_map
flatten

[strategy sat]
use sat
depth 2
timeout 10

[strategy abc]
use sby
engine abc pdr
