-f rtl/zm_base.f
-f rtl/zm_checkers.f
dv/tb/base/tb_zm_base.sv
