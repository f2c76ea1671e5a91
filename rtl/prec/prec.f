rtl/prec/zm_prec_pkg.sv
rtl/prec/zm_prec_store.sv
rtl/prec/zm_prec_array.sv
rtl/prec/zm_prec.sv
