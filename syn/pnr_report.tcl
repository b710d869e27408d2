source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# extracted parasitics at both corners
foreach corner {WC BC} {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(PNR_REPORT) w]

# cells and area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type eq "CORE_WELLTAP" || $type eq "CORE_SPACER"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# signal nets with two or more pins and no routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $out "unrouted_net [$net getName]"
    }
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted $unrouted"

# timing after routing
foreach corner {WC BC} {
  foreach {name check} {setup max hold min} {
    puts $out [format "%s_%s %.1f" $name $corner [sta::worst_slack -$check -corner $corner]]
  }
}

# register to macro pin hold, the worst path per corner
set macro_pins {}
foreach cell [get_cells -hierarchical *] {
  if {[[[sta::sta_to_db_inst $cell] getMaster] isBlock]} {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      lappend macro_pins $pin
    }
  }
}
if {[llength $macro_pins] > 0} {
  foreach corner {WC BC} {
    foreach {key from} [list macro_hold {} register_macro_hold [list -from [all_registers]]] {
      foreach end [find_timing_paths -path_delay min {*}$from -to $macro_pins -corner $corner \
        -group_path_count 1 -endpoint_path_count 1] {
        puts $out [format "%s_%s %.1f %s %s" $key $corner [get_property $end slack] \
          [get_full_name [get_property $end endpoint]] [get_full_name [get_property $end startpoint]]]
      }
    }
  }
}
puts $out "done"
close $out

foreach corner {WC BC} {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 5 -format end
    report_checks -path_delay $check -corner $corner
  }
}
