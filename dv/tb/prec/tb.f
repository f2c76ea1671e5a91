-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/prec/prec.f
-f rtl/common/common_checkers.f
-f rtl/prec/prec_checkers.f
rtl/if/zm_stream_checker.sv
dv/tb/prec/tb_prec.sv
