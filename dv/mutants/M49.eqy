# ============================================================================
# M49.eqy : equivalence of mutant M49 of zm_inv_neumann, two layers
# ============================================================================

# Both designs start from their reset state, which the reset simulation
# writes as initial values
[gold]
read_slang --allow-toplevel-iface-ports -G NUM_LAYER=2 --top zm_inv_neumann rtl/common/macros/fakeram7_256x256.sv rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeram7_2048x39.sv rtl/common/macros/fakeram7_128x64.sv rtl/common/macros/fakeram7_256x32.sv rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv  rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/if/zm_mem_if.sv  rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_rsqrt_seed.sv rtl/common/zm_ram_sp.sv rtl/common/zm_ram_1r1w.sv rtl/common/zm_fifo.sv rtl/common/zm_wrr_arb.sv rtl/common/zm_cmul.sv rtl/common/zm_max_tree.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/common/zm_rsqrt.sv  rtl/inv/zm_inv_pkg.sv rtl/inv/zm_inv_ufloat.sv rtl/inv/zm_inv_neumann.sv
prep -top zm_inv_neumann
memory_map
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --allow-toplevel-iface-ports -G NUM_LAYER=2 --top zm_inv_neumann rtl/common/macros/fakeram7_256x256.sv rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeram7_2048x39.sv rtl/common/macros/fakeram7_128x64.sv rtl/common/macros/fakeram7_256x32.sv rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv  rtl/zm_pkg.sv rtl/if/zm_stream_if.sv rtl/if/zm_mem_if.sv  rtl/common/zm_ram_pkg.sv rtl/common/zm_recip_seed.sv rtl/common/zm_rsqrt_seed.sv rtl/common/zm_ram_sp.sv rtl/common/zm_ram_1r1w.sv rtl/common/zm_fifo.sv rtl/common/zm_wrr_arb.sv rtl/common/zm_cmul.sv rtl/common/zm_max_tree.sv rtl/common/zm_ufloat_front.sv rtl/common/zm_recip.sv rtl/common/zm_rsqrt.sv  rtl/inv/zm_inv_pkg.sv rtl/inv/zm_inv_ufloat.sv build/mutants/M49/zm_inv_neumann.sv
prep -top zm_inv_neumann
memory_map
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The sequence registers are left unmatched, so that one partition holds
# both copies and the proof follows them from reset
[match *]
gold-nomatch state_q*
gold-nomatch factors_q*
gold-nomatch layers_q*
gold-nomatch parity_q
gold-nomatch rows_in_q*
gold-nomatch scales_in_q*
gold-nomatch cycle_q*
gold-nomatch step_q*
gold-nomatch all_issued_q

[strategy sat]
use sat
depth 2
timeout 10

# Wide products are hard for sat, and abc merges the identical copies first
[strategy abc]
use sby
engine abc pdr
