yosys -import

# cell views, so that the check below knows every pin's direction
foreach lib $::env(CUT_LIBS) {
  read_liberty -lib $lib
}
foreach netlist $::env(CUT_NETLISTS) {
  read_verilog -noautowire $netlist
}
set top $::env(CUT_TOP)
hierarchy -top $top

# short names, so that the new ports are plain identifiers
set cells {}
foreach module $::env(CUT_MODULES) {
  select -write $::env(CUT_OUT).cells $top/t:$module
  set handle [open $::env(CUT_OUT).cells]
  foreach line [split [string trim [read $handle]] "\n"] {
    lappend cells [string range $line [string length $top/] end]
  }
  close $handle
}
if {[llength $cells] == 0} {
  error "pnr_cut: no instance of $::env(CUT_MODULES) in $top"
}
yosys cd $top
set index 0
foreach cell $cells {
  yosys rename $cell cut$index
  incr index
}
yosys cd ..

# each removed instance's pins become ports of the unit
expose -evert -sep _ $top/c:cut*

# the clock reaches the removed instances through the parent's tree, so their clock pins get no port
delete -port $top/w:cut*_$::env(CUT_CLOCK)
hierarchy -top $top
check -assert
write_verilog -noattr $::env(CUT_OUT)
