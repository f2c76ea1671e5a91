# ============================================================================
# elab.tcl : whole-design elaboration and structural checks
# ============================================================================

yosys -import

# SRAM macros as black boxes from the PDK views, as synthesis sees them
set macro_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach model [glob rtl/common/macros/*.sv] {
  set name [file rootname [file tail $model]]
  yosys read_liberty -lib $macro_dir/$name.lib
}

# Every instance becomes a module of its own
set filelist $::env(ZM_FILELIST)
yosys read_slang --keep-hierarchy --top zm_top -f $filelist
yosys hierarchy -check -top zm_top
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# No combinational loop, undriven or multiply driven net. The small build is
# flattened, so that loops through module ports are found as well. The check
# pass does not finish on the large build within a landing run, so the large
# build gets the latch check alone and shares the small build's RTL checks.
if {$::env(ZM_BUILD) eq "small"} {
  yosys flatten
  yosys check -assert -noinit
}
