rtl/mf/zm_mf_checker.sv
