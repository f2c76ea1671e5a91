-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/dft/dft.f
rtl/demap/zm_demap_pkg.sv
rtl/dfe/zm_dfe_soft.sv
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/dft/dft_checkers.f
rtl/dfe/zm_dfe_soft_checker.sv
dv/tb/dfe_soft/tb_dfe_soft.sv
