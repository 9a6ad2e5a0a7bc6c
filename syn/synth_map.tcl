# Map one kept module to flops and gates, with the other kept modules as black boxes

source [file join [file dirname [info script]] synth_common.tcl]

set module $::env(RTM_MODULE)
set abc_script [env_or RTM_ABC_SCRIPT ""]
set map_dir $out_dir/modules

read_rtlil $out_dir/coarse.il
foreach lib $std_libs {
  read_liberty -lib -ignore_miss_dir -setattr liberty_cell $lib
}

# Keep only the ports of the other kept modules
foreach other [read_list $out_dir/modules.txt] {
  if {$other ne $module} {
    blackbox $other
  }
}
hierarchy -top $module
puts "synth: mapping $module"

# Map the logic to flops and gates
synth -top $module -run fine: -noabc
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

set constr [open $map_dir/$module.constr w]
puts $constr "set_driving_cell $::env(RTM_ABC_DRIVER)"
puts $constr "set_load $::env(RTM_ABC_LOAD)"
close $constr

setundef -zero
# Use the layout flow script, or the shorter built-in one when none is given
set script_args {}
if {$abc_script ne ""} {
  set script_args [list -script $abc_script]
}
abc {*}$script_args {*}$lib_args {*}$dont_use_args -constr $map_dir/$module.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(RTM_TIEHI) -locell {*}$::env(RTM_TIELO)

# Write the netlist of this module alone
write_verilog -noattr -noexpr -nohex -nodec $map_dir/$module.v
puts "synth: $module netlist written"
