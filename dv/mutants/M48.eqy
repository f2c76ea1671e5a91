# ============================================================================
# M48.eqy : equivalence of mutant M48 of zm_inv_neumann, two layers
# ============================================================================

[gold]
read_slang --allow-toplevel-iface-ports -G NUM_LAYER=2 --top zm_inv_neumann rtl/common/macros/fakeram7_256x256.sv rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeram7_2048x39.sv rtl/common/macros/fakeram7_128x64.sv rtl/common/macros/fakeram7_256x32.sv rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv  rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/if/zm_mem_if.sv  rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_rsqrt_seed.sv rtl/common/zm_ram_sp.sv rtl/common/zm_ram_1r1w.sv rtl/common/zm_fifo.sv rtl/common/zm_wrr_arb.sv rtl/common/zm_cmul.sv rtl/common/zm_max_tree.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/common/zm_rsqrt.sv  rtl/inv/zm_inv_pkg.sv rtl/inv/zm_inv_ufloat.sv rtl/inv/zm_inv_neumann.sv
prep -top zm_inv_neumann
memory_map
flatten

[gate]
read_slang --allow-toplevel-iface-ports -G NUM_LAYER=2 --top zm_inv_neumann rtl/common/macros/fakeram7_256x256.sv rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeram7_2048x39.sv rtl/common/macros/fakeram7_128x64.sv rtl/common/macros/fakeram7_256x32.sv rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv  rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/if/zm_mem_if.sv  rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_rsqrt_seed.sv rtl/common/zm_ram_sp.sv rtl/common/zm_ram_1r1w.sv rtl/common/zm_fifo.sv rtl/common/zm_wrr_arb.sv rtl/common/zm_cmul.sv rtl/common/zm_max_tree.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/common/zm_rsqrt.sv  rtl/inv/zm_inv_pkg.sv rtl/inv/zm_inv_ufloat.sv build/mutants/M48/zm_inv_neumann.sv
prep -top zm_inv_neumann
memory_map
flatten

# The mutated default differs whenever no factor result is valid, so it and
# its valid flag are left unmatched and the proof compares their readers
[match *]
gold-nomatch factor_last
gold-nomatch factor_valid

[strategy sat]
use sat
depth 2
timeout 10

# Wide products are hard for sat, and abc merges the identical copies first
[strategy abc]
use sby
engine abc pdr
