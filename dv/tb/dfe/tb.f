-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/inv/inv.f
-f rtl/gram/gram.f
-f rtl/dft/dft.f
-f rtl/demap/demap.f
-f rtl/dfe/dfe.f
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/dft/dft_checkers.f
-f rtl/dfe/dfe_checkers.f
dv/tb/dfe/tb_dfe.sv
