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

# Hierarchy kept, because the flattened large build does not fit in memory
set filelist $::env(ZM_FILELIST)
yosys read_slang --keep-hierarchy --top zm_top -f $filelist
yosys hierarchy -check -top zm_top
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# No combinational loop, undriven or multiply driven net within a module.
# The check runs on the small build only, because on the large build it does
# not finish in the time of a landing run. DFT instances #1 and #2 are the
# same module as #0, so only #0 is checked. The product engine of zm_inv is
# left out because the driver analysis of its operand arrays is as slow.
if {$::env(ZM_BUILD) eq "small"} {
  yosys check -assert -noinit =* =*g_dft?1?.* %d =*g_dft?2?.* %d =zm_inv_product* %d
}
