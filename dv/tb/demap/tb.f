-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/common/common_checkers.f
-f rtl/demap/demap.f
-f rtl/demap/demap_checkers.f
dv/tb/demap/tb_demap.sv
