# Timing of the routed layout at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Read the extracted parasitics of the final step
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr-corners: $spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Write the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set line "corner $corner"
  foreach {check min_max} {setup max hold min} {
    set ws [sta::format_time [sta::worst_slack_scene $scene $min_max] 2]
    set tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 2]
    append line " ${check}_ws $ws ${check}_tns $tns"
  }
  puts $report $line
  puts "pnr-corners: $line"
}

# Count the signal nets with pins to connect but no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts "pnr-corners: unrouted_nets $unrouted"
close $report

# Append the worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -path_delay $min_max -scenes $corner -group_path_count 5 \
      -format end >> $::env(REPORTS_DIR)/6_corners.rpt
    report_checks -path_delay $min_max -scenes $corner \
      -fields {slew cap fanout} >> $::env(REPORTS_DIR)/6_corners.rpt
  }
}
