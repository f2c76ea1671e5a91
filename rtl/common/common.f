rtl/common/zm_ram_pkg.sv
rtl/common/zm_recip_seed.sv
rtl/common/zm_rsqrt_seed.sv
rtl/common/zm_ram_sp.sv
rtl/common/zm_ram_1r1w.sv
rtl/common/zm_fifo.sv
rtl/common/zm_wrr_arb.sv
rtl/common/zm_cmul.sv
rtl/common/zm_max_tree.sv
rtl/common/zm_ufloat_front.sv
rtl/common/zm_recip.sv
rtl/common/zm_rsqrt.sv
