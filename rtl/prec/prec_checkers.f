rtl/prec/zm_prec_checker.sv
