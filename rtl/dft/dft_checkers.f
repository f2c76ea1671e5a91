rtl/dft/zm_dft_checker.sv
rtl/dft/zm_dft_bank_checker.sv
rtl/dft/zm_dft_store_checker.sv
rtl/dft/zm_dft_slot_checker.sv
