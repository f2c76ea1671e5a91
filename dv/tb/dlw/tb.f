-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/gram/gram.f
-f rtl/inv/inv.f
-f rtl/prec/prec.f
-f rtl/dlw/dlw.f
-f rtl/common/common_checkers.f
-f rtl/gram/gram_checkers.f
-f rtl/inv/inv_checkers.f
-f rtl/dlw/dlw_checkers.f
rtl/if/zm_stream_checker.sv
dv/tb/dlw/tb_dlw.sv
