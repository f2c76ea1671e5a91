-f rtl/zm_base.f
-f rtl/common/macros.f
-f rtl/common/common.f
-f rtl/dft/dft.f
-f rtl/demap/demap.f
rtl/top/zm_top.sv
