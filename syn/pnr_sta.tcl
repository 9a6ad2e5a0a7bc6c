# Timing of a layout step with the project constraints

source $::env(SCRIPTS_DIR)/load.tcl

set run_dir $::env(PNR_STA_RESULTS)
if { ![file isdirectory $run_dir] } {
  error "pnr-sta: $run_dir is not a flow results folder"
}

# Pick the last step written, or the one asked for
if { [env_var_exists_and_non_empty PNR_STA_ODB] } {
  set odb $::env(PNR_STA_ODB)
} else {
  set odb ""
  foreach step {6_final 5_route 5_1_grt 4_cts 4_1_cts 3_place} {
    if { [file exists $run_dir/$step.odb] } {
      set odb $step.odb
      break
    }
  }
}
if { $odb eq "" || ![file exists $run_dir/$odb] } {
  error "pnr-sta: no layout step in $run_dir"
}
puts "pnr-sta: $run_dir/$odb with $::env(SDC_FILE)"

# Load the step with the libraries of both corners and the project constraints
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $run_dir/$odb
read_sdc $::env(SDC_FILE)
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl

# Build the clock tree of a placed step as the flow does, without its timing repair
if { [string match 3_* $odb] } {
  puts "pnr-sta: no clock tree in $odb, building one without timing repair"
  repair_clock_inverters
  set cts_args [list -sink_clustering_enable -repair_clock_nets]
  append_env_var cts_args CTS_BUF_DISTANCE -distance_between_buffers 1
  append_env_var cts_args CTS_CLUSTER_SIZE -sink_clustering_size 1
  append_env_var cts_args CTS_CLUSTER_DIAMETER -sink_clustering_max_diameter 1
  append_env_var cts_args CTS_BUF_LIST -buf_list 1
  append_env_var cts_args CTS_LIB_NAME -library 1
  if { [env_var_exists_and_non_empty CTS_ARGS] } {
    set cts_args $::env(CTS_ARGS)
  }
  set_dont_use $::env(DONT_USE_CELLS)
  clock_tree_synthesis {*}$cts_args
  set_placement_padding -global \
    -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
    -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
  detailed_placement
}
set_propagated_clock [all_clocks]

# Use the extracted parasitics of the final step, else estimate them from placement
set spef [file rootname $run_dir/$odb].spef
if { [file exists $spef] } {
  puts "pnr-sta: parasitics from $spef"
  read_spef $spef
  set parasitics spef
} else {
  puts "pnr-sta: parasitics estimated from placement"
  estimate_parasitics -placement
  set parasitics placement
}

# Split the start and end points into ports, flip-flops and macros
set clk_port [get_ports clk]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set outputs [all_outputs]
set launch [all_registers -clock_pins]
set flop_ends {}
set macro_ends {}
foreach pin [all_registers -data_pins] {
  if { [get_property [get_cells -of_objects $pin] is_memory] } {
    lappend macro_ends $pin
  } else {
    lappend flop_ends $pin
  }
}

set classes [list \
  in2reg $inputs $flop_ends \
  in2macro $inputs $macro_ends \
  reg2reg $launch $flop_ends \
  reg2macro $launch $macro_ends \
  reg2out $launch $outputs \
  in2out $inputs $outputs]

# Return the worst path end of a class, or nothing when the class has no path
proc worst_end { scene min_max from to } {
  if { [llength $from] == 0 || [llength $to] == 0 } {
    return ""
  }
  set worst ""
  foreach end [find_timing_paths -from $from -to $to -path_delay $min_max \
                 -scenes $scene -group_path_count 1 -endpoint_path_count 1] {
    if { $worst eq "" || [get_property $end slack] < [get_property $worst slack] } {
      set worst $end
    }
  }
  return $worst
}

# Count the end points of a class with less slack than a margin
proc count_below { scene min_max from to margin } {
  if { [llength $from] == 0 || [llength $to] == 0 } {
    return 0
  }
  return [llength [find_timing_paths -from $from -to $to -path_delay $min_max \
                     -scenes $scene -slack_max $margin -group_path_count 1000000 \
                     -endpoint_path_count 1]]
}

set setup_margin 100
if { [env_var_exists_and_non_empty PNR_STA_SETUP_MARGIN] } {
  set setup_margin $::env(PNR_STA_SETUP_MARGIN)
}

set report_file $::env(REPORTS_DIR)/pnr_sta.rpt
set report [open $report_file w]
puts $report "step $run_dir/$odb"
puts $report "constraints $::env(SDC_FILE)"
puts $report "parasitics $parasitics"
puts $report "end points counted below $setup_margin ps of setup slack and below 0 ps of hold slack"
puts $report [format "%-6s %-5s %-9s %10s %6s  %s" corner check class slack_ps below "start -> end"]

# Write the worst slack of each corner, check and class
set details {}
foreach corner $::env(CORNERS) {
  foreach {check min_max margin} [list setup max $setup_margin hold min 0] {
    foreach {class from to} $classes {
      set end [worst_end $corner $min_max $from $to]
      if { $end eq "" } {
        set line [format "%-6s %-5s %-9s %10s %6s  %s" $corner $check $class - - "no path"]
      } else {
        set start [get_property $end startpoint]
        set finish [get_property $end endpoint]
        set slack [format %.1f [get_property $end slack]]
        set below [count_below $corner $min_max $from $to $margin]
        set line [format "%-6s %-5s %-9s %10s %6d  %s -> %s" $corner $check $class $slack \
                    $below [get_full_name $start] [get_full_name $finish]]
        lappend details $corner $min_max $start $finish
      }
      puts $report $line
      puts "pnr-sta: $line"
    }
  }
}

# List the setup end points below the margin at each corner
foreach corner $::env(CORNERS) {
  puts $report "\nsetup end points below $setup_margin ps, corner $corner, worst 30"
  foreach end [find_timing_paths -path_delay max -scenes $corner -slack_max $setup_margin \
                 -group_path_count 30 -endpoint_path_count 1 -sort_by_slack] {
    puts $report [format "%10.1f  %s -> %s" [get_property $end slack] \
                    [get_full_name [get_property $end startpoint]] \
                    [get_full_name [get_property $end endpoint]]]
  }
}

# Append the clock latency and the worst path of every class in full
foreach corner $::env(CORNERS) {
  puts $report "\nclock latency, corner $corner"
  close $report
  report_clock_latency -scenes $corner >> $report_file
  set report [open $report_file a]
}
close $report
foreach {corner min_max start finish} $details {
  report_checks -from $start -to $finish -path_delay $min_max \
    -scenes $corner -format full_clock_expanded -fields {slew cap fanout} >> $report_file
}
puts "pnr-sta: report in $report_file"
