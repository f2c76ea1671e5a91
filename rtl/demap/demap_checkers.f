rtl/demap/zm_demap_checker.sv
rtl/demap/zm_demap_lane_checker.sv
