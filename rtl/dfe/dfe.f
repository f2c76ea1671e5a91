rtl/dfe/zm_dfe_pkg.sv
rtl/dfe/zm_dfe_log_table.sv
rtl/dfe/zm_dfe_feed.sv
rtl/dfe/zm_dfe_gap.sv
rtl/dfe/zm_dfe_weights.sv
rtl/dfe/zm_dfe_fetch.sv
rtl/dfe/zm_dfe_array.sv
rtl/dfe/zm_dfe_turn.sv
rtl/dfe/zm_dfe_fbfeed.sv
rtl/dfe/zm_dfe_fbfetch.sv
rtl/dfe/zm_dfe_resid.sv
rtl/dfe/zm_dfe_fb.sv
rtl/dfe/zm_dfe_soft.sv
rtl/dfe/zm_dfe.sv
