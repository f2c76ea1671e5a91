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

# With ZM_ELAB_HIERARCHY=1 the hierarchy is kept and each instance becomes a
# module of its own, checked alone. A loop through module ports is then missed,
# so the flat read is used wherever the check pass finishes on it.
# Unpacked arrays are read as registers, which is what the RAM wrappers leave
# to synthesis. Read as memories, arrays written in loops became memory cells
# with thousands of ports, and the check pass did not finish on them.
set filelist $::env(ZM_FILELIST)
set keep_hierarchy [expr {[info exists ::env(ZM_ELAB_HIERARCHY)] && $::env(ZM_ELAB_HIERARCHY) eq "1"}]
if {$keep_hierarchy} {
  yosys read_slang --no-implicit-memories --keep-hierarchy --top zm_top -f $filelist
} else {
  yosys read_slang --no-implicit-memories --top zm_top -f $filelist
}
yosys hierarchy -check -top zm_top

# The frontend lowers every process, so none is left for proc
yosys select -assert-none p:*

# No latch cell. A latch the frontend builds as a feedback multiplexer is
# found by the loop check below.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# No combinational loop, undriven or multiply driven net
yosys check -assert -noinit

# No variable that is read but never assigned. The frontend drives such a
# variable through a buffer from an all-x constant, which the check pass above
# counts as a driver, so those buffers are searched for here.
set buffer_dump build/elab/[file rootname [file tail $filelist]].buffers
yosys tee -q -o $buffer_dump dump t:\$buf
set handle [open $buffer_dump r]
set undriven 0
set module ""
set cell ""
while {[gets $handle line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s*cell \S+ (\S+)} $line -> name]} {
    set cell $name
  } elseif {[regexp {^\s*connect \\A [0-9]+'x+$} $line]} {
    puts "undriven: buffer $cell of $module is fed by an undefined constant"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven variables are read but never assigned"
}
