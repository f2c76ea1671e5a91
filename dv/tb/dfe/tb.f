-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/inv/inv.f
-f rtl/gram/gram.f
-f rtl/dfe/dfe.f
-f rtl/common/common_checkers.f
dv/tb/dfe/tb_dfe.sv
