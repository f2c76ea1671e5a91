rtl/gram/zm_gram_pkg.sv
rtl/gram/zm_gram_noise.sv
rtl/gram/zm_gram_weight.sv
rtl/gram/zm_gram_store.sv
rtl/gram/zm_gram_array.sv
rtl/gram/zm_gram_readout.sv
rtl/gram/zm_gram_outq.sv
rtl/gram/zm_gram.sv
