-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/gram/gram.f
-f rtl/mf/mf.f
-f rtl/common/common_checkers.f
-f rtl/gram/gram_checkers.f
-f rtl/mf/mf_checkers.f
dv/tb/mf/tb_gram_mf.sv
