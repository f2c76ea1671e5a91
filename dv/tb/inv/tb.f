-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/inv/inv.f
-f rtl/inv/inv_checkers.f
dv/tb/inv/tb_inv.sv
