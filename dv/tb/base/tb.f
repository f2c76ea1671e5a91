-f rtl/zm_base.f
rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
dv/tb/base/tb_zm_base.sv
