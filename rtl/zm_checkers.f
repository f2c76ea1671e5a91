rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
