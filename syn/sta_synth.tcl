# setup and hold at both corners on linked unit netlists, after buffering and before placement
set top $::env(STA_TOP)
set platform $::env(STA_PLATFORM_DIR)
set lib_dir $platform/lib/NLDM
set macros $::env(STA_MACROS)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

define_corners WC BC
foreach corner {WC BC} {
  set tag [expr {$corner eq "WC" ? "SS" : "FF"}]
  foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_${tag}_nldm_*.lib*] {
    read_liberty -corner $corner $lib
  }
  foreach macro $macros {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

# the unit and every unit below it, one module per file
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(STA_SDC)

# high-fanout nets are buffered as the flow does before placement
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 24 [current_design]
repair_design

utl::report "instances [llength [get_cells -hierarchical *]]"
foreach corner {WC BC} {
  foreach {check name} {max setup min hold} {
    utl::report [format "worst %s %s %.1f" $name $corner [sta::worst_slack -$check -corner $corner]]
  }
}
utl::report [format "tns setup %.1f" [sta::total_negative_slack -max]]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3

# failing endpoints, worst path of each
foreach corner {WC BC} {
  foreach {check name} {max setup min hold} {
    utl::report "begin failing $name $corner"
    report_checks -path_delay $check -corner $corner -slack_max 0 -group_path_count 100000 \
      -endpoint_path_count 1 -format summary -no_line_splits
    utl::report "end failing"
  }
}

# arrival at the outputs, which the parent's port budget must cover
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set register_clocks [all_registers -clock_pins]
foreach corner {WC BC} {
  foreach check {max min} {
    utl::report "begin outputs $check $corner"
    report_checks -path_delay $check -corner $corner -to $data_outputs -group_path_count 1 -format end -no_line_splits
    utl::report "end outputs"
  }

  # outputs launched by registers, apart from the paths of feedthrough outputs
  utl::report "begin registered max $corner"
  if { [llength $register_clocks] > 0 } {
    report_checks -path_delay max -corner $corner -from $register_clocks -to $data_outputs -group_path_count 1 \
      -format end -no_line_splits
  } else {
    utl::report "No paths found."
  }
  utl::report "end registered"

  # latest path of every output, so that a launch point that is neither a register nor an input shows
  utl::report "begin every output max $corner"
  report_checks -path_delay max -corner $corner -to $data_outputs -group_path_count 100000 -endpoint_path_count 1 \
    -format end -no_line_splits
  utl::report "end every"
}
utl::report "begin feedthrough"
report_checks -path_delay max -corner WC -from $data_inputs -to $data_outputs -group_path_count 100000 \
  -endpoint_path_count 1 -format end -no_line_splits
utl::report "end feedthrough"

# with port models in place of the units, the arrival at their input registers is the glue delay
if { [info exists ::env(STA_PORT_MODELS)] } {
  set model_inputs [get_pins -hierarchical */model_in_*/D]
  set model_launch [get_pins -hierarchical -quiet {*/model_out_*/CLK */model_through_*/CLK}]
  set model_through [get_pins -hierarchical -quiet */model_through_*/CLK]
  set glue_registers {}
  foreach pin [all_registers -data_pins] {
    if { ![string match */model_in_*/D [get_full_name $pin]] } {
      lappend glue_registers $pin
    }
  }
  foreach corner {WC BC} {
    foreach check {max min} {
      foreach {name from to} [list ports_to_units $data_inputs $model_inputs \
                                units_to_units $model_launch $model_inputs \
                                units_to_ports $model_launch $data_outputs \
                                units_to_registers $model_launch $glue_registers] {
        utl::report "begin glue $name $check $corner"
        if { [llength $to] > 0 } {
          report_checks -path_delay $check -corner $corner -from $from -to $to -group_path_count 1 -format end -no_line_splits
        } else {
          utl::report "No paths found."
        }
        utl::report "end glue"
      }
    }
  }

  # Every endpoint of a feedthrough output is listed, because such an output is launched by the unit's
  # inputs and its arrival holds only where it goes straight to a block output.
  utl::report "through outputs [llength $model_through]"
  foreach clock_pin $model_through {
    regsub {model_through_(.*)/CLK$} [get_full_name $clock_pin] {\1} output
    utl::report "begin through $output"
    foreach path_end [find_timing_paths -path_delay max -corner WC -from $clock_pin -group_path_count 100000 \
                        -endpoint_path_count 1] {
      set pin [get_full_name [get_property $path_end endpoint]]
      if { [regsub {model_in_(.*)/D$} $pin {\1} unit_input] } {
        utl::report "reaches unit $unit_input"
      } elseif { [string first / $pin] < 0 } {
        utl::report "reaches port $pin"
      } else {
        utl::report "reaches pin $pin"
      }
    }
    utl::report "end through"
  }
}

utl::report "sta done"
