# one module per instance, macros left as black boxes, ahead of hier_split.py
yosys -import

set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $::env(HIER_TOP) {*}$::env(VERILOG_DEFINES)]
dict for {key value} $::env(HIER_TOP_PARAMS) {
  lappend slang_args -G "$key=$value"
}
lappend slang_args {*}$::env(VERILOG_FILES)
foreach lib $::env(ADDITIONAL_LIBS) {
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
# the hold buffer cell that the RAM wrappers place at the macro pins, declared in asap7_macros.sv
lappend slang_args --blackboxed-module HB4xp67_ASAP7_75t_R

read_slang {*}$slang_args
hierarchy -check -top $::env(HIER_TOP)
setattr -unset src
write_rtlil $::env(HIER_RTLIL)
