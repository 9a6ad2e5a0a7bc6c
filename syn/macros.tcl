# Count the RAM macros of one top after elaboration

yosys -import

set top $::env(RTM_TOP)
set out_dir $::env(RTM_OUT)

foreach lib $::env(RTM_MACRO_LIBS) {
  read_liberty -lib $lib
}
set param_args {}
foreach pair $::env(RTM_PARAMS) {
  lappend param_args -G $pair
}
read_slang -D SYNTHESIS -D RTM_ASAP7_MACROS --ignore-assertions --compat=vcs \
  --top $top {*}$param_args -f $::env(RTM_FLIST)
hierarchy -check -top $top
flatten
set report [open $out_dir/macros.txt w]
foreach macro $::env(RTM_MACROS) {
  set cells [string trim [tee -q -s result.string select -list $top/t:$macro]]
  set count [llength [split $cells "\n"]]
  if {$cells eq ""} {
    set count 0
  }
  puts $report "$macro $count"
}
close $report
