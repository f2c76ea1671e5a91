--timescale 1ps/1ps
-f dv/bfm/bfm.f
dv/tb/top/tb_zm_bfm.sv
