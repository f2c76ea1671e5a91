-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/dft/dft.f
-f rtl/dft/dft_checkers.f
dv/tb/dft/tb_zm_dft.sv
