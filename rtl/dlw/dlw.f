rtl/dlw/zm_dlw_pkg.sv
rtl/dlw/zm_dlw_jobs.sv
rtl/dlw/zm_dlw_issue.sv
rtl/dlw/zm_dlw_feed.sv
rtl/dlw/zm_dlw_array.sv
rtl/dlw/zm_dlw_gain.sv
rtl/dlw/zm_dlw_out.sv
rtl/dlw/zm_dlw.sv
