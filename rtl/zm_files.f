-f rtl/zm_base.f
rtl/top/zm_top.sv
