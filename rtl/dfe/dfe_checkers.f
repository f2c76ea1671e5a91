rtl/dfe/zm_dfe_checker.sv
rtl/dfe/zm_dfe_soft_checker.sv
