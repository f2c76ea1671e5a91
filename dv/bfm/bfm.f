dv/bfm/zm_axis_checker.sv
dv/bfm/zm_axi_checker.sv
dv/bfm/zm_apb_checker.sv
dv/bfm/zm_axis_source.sv
dv/bfm/zm_axis_sink.sv
dv/bfm/zm_axi_mem.sv
dv/bfm/zm_apb_manager.sv
