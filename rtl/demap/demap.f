rtl/demap/zm_demap_pkg.sv
rtl/demap/zm_demap_tanh_pkg.sv
rtl/demap/zm_demap_llr.sv
rtl/demap/zm_demap_soft.sv
rtl/demap/zm_demap_pack.sv
rtl/demap/zm_demap_delta.sv
rtl/demap/zm_demap_lane.sv
rtl/demap/zm_demap_out.sv
rtl/demap/zm_demap.sv
