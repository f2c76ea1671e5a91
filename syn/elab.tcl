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
# variable, or the never-assigned bits of it, through a buffer from a constant
# with x bits, which the check pass above counts as a driver. Every such
# buffer is listed with the signal it drives. The dump names no module when
# the design is flat, and the signal then carries the instance path.
set buffer_dump build/elab/[file rootname [file tail $filelist]].buffers
yosys tee -q -o $buffer_dump dump t:\$buf
set handle [open $buffer_dump r]
set undriven 0
set source ""
set module_source ""
set module zm_top
set cell ""
set constant ""
while {[gets $handle line] >= 0} {
  if {[regexp {^attribute \\src "([^":]*)} $line -> file_name]} {
    set source $file_name
  } elseif {[regexp {^module (\S+)} $line -> name]} {
    set module $name
    set module_source $source
    set source ""
  } elseif {[regexp {^\s*cell \S+ (\S+)} $line -> name]} {
    set cell $name
    set constant ""
  } elseif {[regexp {^\s*connect \\A (.*)$} $line -> driver]} {
    if {[regexp {(^|[\s\{])[0-9]+'[01xzm-]*x} $driver]} {
      set constant $driver
    }
  } elseif {[regexp {^\s*connect \\Y (.*)$} $line -> signal] && $constant ne ""} {
    set place $module
    if {$module_source ne ""} {
      append place " ($module_source)"
    }
    puts "undriven: $signal in $place, fed by $constant through buffer $cell"
    incr undriven
    set constant ""
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven buffers feed variables that are read but never assigned"
}
