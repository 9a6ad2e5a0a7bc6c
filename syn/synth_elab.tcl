# Elaborate the design, keep the hierarchy at the listed modules and run the coarse steps

source [file join [file dirname [info script]] synth_common.tcl]

set flist $::env(RTM_FLIST)
set params [env_or RTM_PARAMS ""]
set keep_names [env_or RTM_KEEP ""]
set abc_script [env_or RTM_ABC_SCRIPT ""]
set flop_max_bits 4096

foreach lib $macro_libs {
  read_liberty -lib $lib
}

# Override top parameters, slang ignores those the top does not declare
set param_args {}
foreach pair $params {
  lappend param_args -G $pair
}
puts "synth: top $top, parameters: $params"
set settings [open $out_dir/settings.txt w]
puts $settings "top $top"
puts $settings "parameters $params"
puts $settings "abc_script [expr {$abc_script eq "" ? "built-in" : [file tail $abc_script]}]"
puts $settings "kept modules $keep_names"
close $settings

# Elaborate with the macro mapping in the RAM wrappers, one module per instance
read_slang -D SYNTHESIS -D RTM_ASAP7_MACROS --ignore-assertions --compat=vcs \
  --keep-hierarchy --top $top {*}$param_args -f $flist

# Drop initial values, which no ASAP7 flop can hold
setattr -unset init
hierarchy -check -top $top

# Merge the modules elaborated once per instance, one per parameter set
write_rtlil $out_dir/elab.il
set script_dir [file dirname [info script]]
puts [exec [env_or PYTHON python3] $script_dir/merge_modules.py $out_dir/elab.il $out_dir/merged.il \
  --top $top --keep $keep_names --list $out_dir/modules.txt --keys $out_dir/keys.txt]
design -reset
read_rtlil $out_dir/merged.il
file delete $out_dir/elab.il $out_dir/merged.il

# Flatten every module but the kept ones into its parent
set kept [read_list $out_dir/modules.txt]
foreach module $kept {
  setattr -mod -set keep_hierarchy 1 $module
}
flatten
hierarchy -check -top $top
puts "synth: [llength $kept] modules kept: $kept"

proc list_modules {selection} {
  set text [string trim [tee -q -s result.string select -list {*}$selection]]
  if {$text eq ""} {
    return {}
  }
  return [split $text "\n"]
}

# Run the coarse steps and refuse any large array left behind
synth -top $top -run :fine -noabc
set too_big 0
set mem_report [open $out_dir/memories.txt w]
foreach mem [list_modules t:\$mem_v2] {
  set slash [string first "/" $mem]
  set module [string range $mem 0 [expr {$slash - 1}]]
  set cell [string range $mem [expr {$slash + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr {$width * $size}]
  puts $mem_report "$module $cell $size x $width = $bits bits"
  if {$bits > $flop_max_bits} {
    puts "synth: ERROR array $cell in $module of $size x $width = $bits bits is over $flop_max_bits bits"
    incr too_big
  }
}
close $mem_report
if {$too_big > 0} {
  error "synth: $too_big arrays over $flop_max_bits bits are not mapped to macros"
}

# Record the instances of kept modules in the top for the timing groups
set instances [open $out_dir/instances.txt w]
foreach module [read_list $out_dir/modules.txt] {
  foreach cell [list_modules "$top/t:$module"] {
    puts $instances "[string range $cell [expr {[string length $top] + 1}] end] $module"
  }
}
close $instances

# Map the largest modules first, by the bits of their wires
set sizes {}
foreach module [read_list $out_dir/modules.txt] {
  regexp {([0-9]+) +wire bits} [tee -q -s result.string stat $module] -> count
  lappend sizes [list $module $count]
}
set order [open $out_dir/map_order.txt w]
foreach entry [lsort -integer -decreasing -index 1 $sizes] {
  puts $order [lindex $entry 0]
}
close $order

write_rtlil $out_dir/coarse.il
puts "synth: coarse netlist written"
