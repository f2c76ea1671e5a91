rtl/dfe/zm_dfe_checker.sv
