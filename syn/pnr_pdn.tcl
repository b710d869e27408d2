add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# stripes from M5 up to the top routing layer, which carries the power pins
set tech [ord::get_db_tech]
set top [[$tech findLayer $::env(MAX_ROUTING_LAYER)] getRoutingLevel]
set base [[$tech findLayer M5] getRoutingLevel]
if {$top < $base} {
  error "pnr_pdn: top routing layer $::env(MAX_ROUTING_LAYER) is below M5"
}
proc routing_layer {level} {
  foreach layer [[ord::get_db_tech] getLayers] {
    if {[$layer getType] eq "ROUTING" && [$layer getRoutingLevel] == $level} {
      return [$layer getName]
    }
  }
  error "pnr_pdn: no routing layer at level $level"
}

define_pdn_grid -name {core} -voltage_domains {CORE} -pins [routing_layer $top]
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_connect -grid {core} -layers {M2 M5}
for {set level [expr {$base + 1}]} {$level <= $top} {incr level} {
  set layer [routing_layer $level]
  if {$level == $base + 1} {
    add_pdn_stripe -grid {core} -layer $layer -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
  } else {
    add_pdn_stripe -grid {core} -layer $layer -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
  }
  add_pdn_connect -grid {core} -layers [list [routing_layer [expr {$level - 1}]] $layer]
}

# Each macro or child block is connected from the layer just above its power pins. A child block
# occupies every layer up to its pins, so only the layers above it cross it.
set masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set level 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING" && [$layer getRoutingLevel] > $level} {
          set level [$layer getRoutingLevel]
        }
      }
    }
  }
  if {$level == 0} {
    error "pnr_pdn: [$master getName] has no power pin"
  }
  if {$level >= $top} {
    error "pnr_pdn: power pins of [$master getName] on [routing_layer $level], not below the top layer [routing_layer $top]"
  }
  dict set masters $level [$master getName] 1
}
dict for {level names} $masters {
  set layer [routing_layer $level]
  define_pdn_grid -macro -cells [dict keys $names] -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} -name macros_$layer
  add_pdn_connect -grid macros_$layer -layers [list $layer [routing_layer [expr {$level + 1}]]]
}
