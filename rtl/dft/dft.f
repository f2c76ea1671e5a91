rtl/dft/zm_dft_pkg.sv
rtl/dft/zm_dft_table_pkg.sv
rtl/dft/zm_dft_delay.sv
rtl/dft/zm_dft_cmul.sv
rtl/dft/zm_dft_twiddle.sv
rtl/dft/zm_dft_store.sv
rtl/dft/zm_dft_input.sv
rtl/dft/zm_dft_slot.sv
rtl/dft/zm_dft_output.sv
rtl/dft/zm_dft.sv
