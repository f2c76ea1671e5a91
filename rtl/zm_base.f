rtl/zm_pkg.sv
rtl/if/zm_stream_if.sv
rtl/if/zm_mem_if.sv
