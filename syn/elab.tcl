# ============================================================================
# elab.tcl : whole-design elaboration and structural checks
# ============================================================================

yosys -import

set filelist $::env(ZM_FILELIST)
yosys read_slang --top zm_top -f $filelist
yosys hierarchy -check -top zm_top
yosys proc
yosys flatten
yosys opt_clean

# No latch, no combinational loop, no undriven or multiply driven net
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit
