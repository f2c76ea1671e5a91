rtl/if/zm_stream_checker.sv
rtl/if/zm_mem_checker.sv
-f rtl/common/common_checkers.f
-f rtl/dft/dft_checkers.f
-f rtl/demap/demap_checkers.f
