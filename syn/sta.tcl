# Timing of the synthesized netlist at the slow corner

set top $::env(RTM_TOP)
set out_dir $::env(RTM_OUT)
set unit $::env(RTM_UNIT)
set path_count 20

# Read the views, the netlist and the constraints
foreach lef $::env(RTM_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(RTM_STD_LIBS) $::env(RTM_MACRO_LIBS)] {
  read_liberty $lib
}
# Read the netlist of every kept module and link the hierarchy
proc read_list {path} {
  set file [open $path r]
  set names [split [string trim [read $file]] "\n"]
  close $file
  return $names
}
# Take the modules buffered alone where they were, the others are buffered here
set buffered 0
foreach module [read_list $out_dir/modules.txt] {
  if {[file exists $out_dir/modules/$module.buffered.v]} {
    read_verilog $out_dir/modules/$module.buffered.v
    incr buffered
  } else {
    read_verilog $out_dir/modules/$module.v
  }
}
link_design $top
puts "sta: $unit linked, $buffered modules buffered alone"
read_sdc $::env(RTM_SDC)
set_dont_use [get_lib_cells $::env(RTM_DONT_USE)]

# Drop the reset fan-out, which is buffered only after placement
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Rebuild the buffering as the layout flow would, without wires
puts "sta: $unit worst setup slack as synthesized [format %.1f [worst_slack -max]] ps"
if {$buffered == 0} {
  remove_buffers
}
set start [clock seconds]
repair_design -pre_placement
puts "sta: $unit buffered in [expr {[clock seconds] - $start}] s"

# Group the paths by the unit that holds their end, or by their kind in a flat unit
set unit_of [dict create]
foreach line [read_list $out_dir/instances.txt] {
  if {$line ne ""} {
    lassign $line instance module
    dict set unit_of [string map {\\ ""} $instance] [regsub {^rtm_} $module ""]
  }
}
set registers [all_registers]
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
if {[dict size $unit_of] > 0} {
  set ends [dict create]
  foreach register $registers {
    set name [string map {\\ ""} [get_full_name $register]]
    set instance [lindex [split $name "/"] 0]
    set group [expr {[dict exists $unit_of $instance] ? [dict get $unit_of $instance] : "top"}]
    dict lappend ends $group $register
  }
  dict for {group members} $ends {
    group_path -name $group -to $members
  }
  group_path -name outputs -to [all_outputs]
  puts "sta: $unit paths grouped by unit: [lsort [dict keys $ends]] outputs"
} else {
  group_path -name reg_to_reg -from $registers -to $registers
  group_path -name in_to_reg -from $inputs -to $registers
  group_path -name reg_to_out -from $registers -to [all_outputs]
  group_path -name in_to_out -from $inputs -to [all_outputs]
}

puts "sta: $unit checking constraints"
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout cap slew input_pins} -digits 1 > $out_dir/setup_paths.txt
report_checks -path_delay min -group_path_count 1 -endpoint_path_count 1 -digits 1 > $out_dir/hold_paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt

set wns [worst_slack -max]
set tns [total_negative_slack -max]
set hold [worst_slack -min]
set summary [open $out_dir/timing.txt w]
puts $summary "worst_setup_slack_ps [format %.1f $wns]"
puts $summary "total_negative_slack_ps [format %.1f $tns]"
puts $summary "worst_hold_slack_ps [format %.1f $hold]"
close $summary
puts "sta: $unit worst setup slack [format %.1f $wns] ps, hold [format %.1f $hold] ps"
