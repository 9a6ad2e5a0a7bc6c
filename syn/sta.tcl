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

# Report the reset paths, timed like every other input
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  report_checks -from $reset_ports -path_delay max -fields {fanout cap slew} -digits 1 > $out_dir/reset_paths.txt
  report_checks -from $reset_ports -path_delay min -digits 1 >> $out_dir/reset_paths.txt
}

set wns [worst_slack -max]
set tns [total_negative_slack -max]
set hold [worst_slack -min]
set summary [open $out_dir/timing.txt w]
puts $summary "worst_setup_slack_ps [format %.1f $wns]"
puts $summary "total_negative_slack_ps [format %.1f $tns]"
puts $summary "worst_hold_slack_ps [format %.1f $hold]"
close $summary
puts "sta: $unit worst setup slack [format %.1f $wns] ps, hold [format %.1f $hold] ps"

# Report the worst path through every input bus of each unit, found through
# the bus's leaf loads inside the unit (unit_pins.tcl), as this netlist is flat
if {[dict size $unit_of] > 0} {
  set start [clock seconds]
  set bus_count 0
  set report [open $out_dir/boundary_paths.txt.part w]
  puts $report "# instance bus slack_ps startpoint endpoint launch_cells capture_cells start_instance"
  puts $report "# instance bus unconstrained loads"
  foreach line [read_list $out_dir/unit_pins.txt] {
    lassign $line instance bus loads
    incr bus_count
    set path_end ""
    if {[llength $loads] > 0} {
      set pins [get_pins $loads]
      if {[llength $pins] != [llength $loads]} {
        set missing [expr {[llength $loads] - [llength $pins]}]
        error "sta: $missing loads of $instance/$bus are missing after the repair"
      }
      set path_end [lindex [find_timing_paths -through $pins -path_delay max -sort_by_slack] 0]
    }
    if {$path_end eq ""} {
      puts $report "$instance $bus unconstrained [llength $loads]"
      continue
    }

    # Count the cells by their output pins before and after the first load of
    # the bus, without the launching and capturing elements
    set side launch
    set cells [dict create launch 0 capture 0]
    foreach point [lrange [get_property $path_end points] 1 end] {
      set pin [get_property $point pin]
      if {$side eq "launch" && [lsearch -exact $loads [get_full_name $pin]] >= 0} {
        set side capture
      }
      if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
        dict incr cells $side
      }
    }
    if {$side eq "launch"} {
      error "sta: the worst path through $instance/$bus passes no load of the bus"
    }

    # Name the ends as report_checks does, and the unit of the start
    set fields [list $instance $bus [format %.1f [get_property $path_end slack]]]
    foreach pin [list [get_property $path_end startpoint] [get_property $path_end endpoint]] {
      set name [string map {\\ ""} [get_full_name $pin]]
      lappend fields [expr {[get_property $pin is_port] ? $name : [regsub {/[^/]+$} $name ""]}]
    }
    lappend fields [dict get $cells launch] [dict get $cells capture]
    set start_instance [lindex [split [lindex $fields 3] "/"] 0]
    if {[get_property [get_property $path_end startpoint] is_port]} {
      lappend fields port
    } elseif {[dict exists $unit_of $start_instance]} {
      lappend fields $start_instance
    } else {
      lappend fields top
    }
    puts $report [join $fields " "]
  }

  # Rename the report only once it is complete
  close $report
  file rename -force $out_dir/boundary_paths.txt.part $out_dir/boundary_paths.txt
  puts "sta: $unit worst paths through $bus_count unit input buses in [expr {[clock seconds] - $start}] s"
}
