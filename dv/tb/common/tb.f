-f rtl/zm_base.f
-f rtl/common/common.f
-f rtl/common/macros.f
-f rtl/common/common_checkers.f
dv/tb/common/tb_zm_ram.sv
dv/tb/common/tb_zm_fifo.sv
dv/tb/common/tb_zm_wrr_arb.sv
dv/tb/common/tb_zm_cmul.sv
dv/tb/common/tb_zm_invfn.sv
