rtl/dlw/zm_dlw_checker.sv
