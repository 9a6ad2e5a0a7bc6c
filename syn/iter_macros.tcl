# Macro placement of the solver

# Place the eight stages as a loop of two rows of four, stage 0 at the lower
# left and stage 4 above stage 3, so that each hand-off is to a neighbour.
# The three gradient delay macros of a stage sit in the band between the
# rows, beside the stage that reads them.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_w [ord::dbu_to_microns [$core dx]]
set core_h [ord::dbu_to_microns [$core dy]]

# Instance names keep the escaped brackets of the netlist
proc rtm_macro { name } {
  return [string map {[ \\[ ] \\]} $name]
}

proc rtm_master_size { block name } {
  set inst [$block findInst [rtm_macro $name]]
  if { $inst == "NULL" } {
    error "iter_macros.tcl: no instance $name"
  }
  set master [$inst getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

lassign [rtm_master_size $block {g_stage[0].u_stage}] stage_w stage_h
lassign [rtm_master_size $block {u_delay.u_ram.g_macro.g_row[0].g_col[0].g_128x64.u_macro}] ram_w ram_h

# Spread the columns evenly and keep a margin above and below the rows
set margin 15
set ram_gap 12
set pitch_x [expr { ($core_w - 4 * $stage_w) / 5.0 }]
set row_y [list [expr { $core_y0 + $margin }] [expr { $core_y0 + $core_h - $margin - $stage_h }]]
if { $pitch_x < 20 || [lindex $row_y 1] - [lindex $row_y 0] - $stage_h < 2 * ($margin + $ram_h) + 30 } {
  error "iter_macros.tcl: the core ($core_w x $core_h um) is too small for the stage loop"
}

for { set stage 0 } { $stage < 8 } { incr stage } {
  set column [expr { $stage < 4 ? $stage : 7 - $stage }]
  set row [expr { $stage < 4 ? 0 : 1 }]
  set x [expr { $core_x0 + $pitch_x + $column * ($stage_w + $pitch_x) }]
  set y [lindex $row_y $row]
  place_macro -macro_name [rtm_macro "g_stage\[$stage\].u_stage"] -location [list $x $y] -orientation R0

  # Gradient delay macros of this stage, centred under or over it
  set ram_x [expr { $x + ($stage_w - 3 * $ram_w - 2 * $ram_gap) / 2.0 }]
  set ram_y [expr { $row == 0 ? $y + $stage_h + $margin : $y - $margin - $ram_h }]
  for { set part 0 } { $part < 3 } { incr part } {
    place_macro -macro_name [rtm_macro "u_delay.u_ram.g_macro.g_row\[$part\].g_col\[$stage\].g_128x64.u_macro"] \
      -location [list [expr { $ram_x + $part * ($ram_w + $ram_gap) }] $ram_y] -orientation R0
  }
}
