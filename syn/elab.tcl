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
# flattened, so that loops through module ports are found as well. The large
# build does not fit in memory when flattened, so each of its modules is
# checked on its own. DFT instances #1 and #2 are copies of #0 with the same
# parameters and are left to the check of #0.
if {$::env(ZM_BUILD) eq "small"} {
  yosys flatten
  yosys check -assert -noinit
} else {
  yosys check -assert -noinit =* =*g_dft?1?.* %d =*g_dft?2?.* %d
}
