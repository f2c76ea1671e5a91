--timescale 1ps/1ps
-f rtl/common/macros.f
-f rtl/zm_files.f
-f rtl/zm_checkers.f
-f dv/bfm/bfm.f
+incdir+dv/tb/top
dv/tb/top/tb_zm_top_checker.sv
dv/tb/top/tb_zm_share_checker.sv
dv/tb/top/tb_zm_top_cover.sv
dv/tb/top/tb_zm_top.sv
