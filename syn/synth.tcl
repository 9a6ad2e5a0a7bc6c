# Yosys synthesis to ASAP7 with the RAM macros

yosys -import

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top [env_or RTM_TOP rtm_top]
set flist $::env(RTM_FLIST)
set out_dir $::env(RTM_OUT)
set params [env_or RTM_PARAMS ""]
set std_libs $::env(RTM_STD_LIBS)
set dff_lib $::env(RTM_DFF_LIB)
set macro_libs $::env(RTM_MACRO_LIBS)
set dont_use $::env(RTM_DONT_USE)
set period $::env(RTM_PERIOD)
set abc_script [env_or RTM_ABC_SCRIPT ""]
set flop_max_bits 4096

# Read the macros as black boxes and the cells for the statistics
foreach lib $macro_libs {
  read_liberty -lib $lib
}
foreach lib $std_libs {
  read_liberty -lib -ignore_miss_dir -setattr liberty_cell $lib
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
close $settings

# Elaborate with the macro mapping in the RAM wrappers
read_slang -D SYNTHESIS -D RTM_ASAP7_MACROS --ignore-assertions --compat=vcs \
  --top $top {*}$param_args -f $flist

# Drop initial values, which no ASAP7 flop can hold
setattr -unset init
hierarchy -check -top $top

# Run the coarse steps and refuse any large array left behind
synth -flatten -top $top -run :fine -noabc
set too_big 0
set mem_report [open $out_dir/memories.txt w]
foreach mem [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$mem eq ""} {
    continue
  }
  set slash [string first "/" $mem]
  set module [string range $mem 0 [expr {$slash - 1}]]
  set cell [string range $mem [expr {$slash + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr {$width * $size}]
  puts $mem_report "$cell $size x $width = $bits bits"
  if {$bits > $flop_max_bits} {
    puts "synth: ERROR array $cell of $size x $width = $bits bits is over $flop_max_bits bits"
    incr too_big
  }
}
close $mem_report
if {$too_big > 0} {
  error "synth: $too_big arrays over $flop_max_bits bits are not mapped to macros"
}

# Map the logic to flops and gates
synth -top $top -run fine: -noabc
chformal -remove
delete t:\$print

# Name every flop after its register so that paths can be read
yosys rename -wire
opt -purge

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}

dfflibmap -liberty $dff_lib {*}$dont_use_args
opt

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell $::env(RTM_ABC_DRIVER)"
puts $constr "set_load $::env(RTM_ABC_LOAD)"
close $constr

setundef -zero
# Use the layout flow script, or the shorter built-in one when none is given
set script_args {}
if {$abc_script ne ""} {
  set script_args [list -script $abc_script]
}
abc {*}$script_args {*}$lib_args {*}$dont_use_args -constr $out_dir/abc.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(RTM_TIEHI) -locell {*}$::env(RTM_TIELO)

# Report and write the netlist
set stat_libs {}
foreach lib [concat $std_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -o $out_dir/stat.txt stat {*}$stat_libs
tee -o $out_dir/stat.json stat -json {*}$stat_libs
tee -o $out_dir/check.txt check -mapped
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
puts "synth: netlist written"
