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

# Flat elaboration, so that the checks follow nets through module ports.
# Unpacked arrays are read as registers, which is what the RAM wrappers leave
# to synthesis. Read as memories, arrays written in loops became memory cells
# with thousands of ports, and the check pass did not finish on them.
set filelist $::env(ZM_FILELIST)
yosys read_slang --no-implicit-memories --top zm_top -f $filelist
yosys hierarchy -check -top zm_top

# The frontend lowers every process, so none is left for proc
yosys select -assert-none p:*

# No latch cell. A latch the frontend builds as a feedback multiplexer is
# found by the loop check below.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# No combinational loop, undriven or multiply driven net
yosys check -assert -noinit
