rtl/mf/zm_mf_pkg.sv
rtl/mf/zm_mf_fetch.sv
rtl/mf/zm_mf_array.sv
rtl/mf/zm_mf_out.sv
rtl/mf/zm_mf_chan_store.sv
rtl/mf/zm_mf.sv
