# setup and hold at both corners on a synthesized netlist, before placement
set netlist $::env(STA_NETLIST)
set top $::env(STA_TOP)
set lib_dir $::env(STA_LIB_DIR)

define_corners WC BC
foreach corner {WC BC} {
  set tag [expr {$corner eq "WC" ? "SS" : "FF"}]
  foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_${tag}_nldm_*.lib*] {
    read_liberty -corner $corner $lib
  }
  foreach macro {fakeram7_256x32 fakeregfile_128x64} {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

read_verilog $netlist
link_design $top
read_sdc $::env(STA_SDC)

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -corner BC -group_path_count 3
report_worst_slack -max
report_worst_slack -min
report_tns -max
