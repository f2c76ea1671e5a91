rtl/common/zm_ram_sp_checker.sv
rtl/common/zm_ram_1r1w_checker.sv
rtl/common/zm_fifo_checker.sv
rtl/common/zm_wrr_arb_checker.sv
