set clk_period 2712.67
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# the flow copies this file, so the budgets of crb_dfe.sdc are repeated here rather than sourced
# port delays count from the clock at the unit's first register, because the logic around the unit shares its clock tree
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
# a unit without registers counts from the ideal clock edge
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock {*}$reference $data_inputs
set_input_delay -min $io_min -clock core_clock {*}$reference $data_inputs
set_output_delay -max $io_max -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $io_min -clock core_clock {*}$reference [all_outputs]
