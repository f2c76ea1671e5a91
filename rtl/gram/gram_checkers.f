rtl/gram/zm_gram_checker.sv
rtl/gram/zm_gram_array_checker.sv
rtl/gram/zm_gram_outq_checker.sv
