# Macro placement of the solver chain

# Place the eight stages as a loop of two rows of four, stage 0 at the lower
# left and stage 4 above stage 3, so that each hand-off is to a neighbour.
# The gradient delay macros of a stage sit in the band between the rows,
# beside the stage that reads them, and the output FIFO macros in the middle
# of the band at the left, next to the ports.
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
    error "chain_macros.tcl: no instance $name"
  }
  set master [$inst getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

proc rtm_place { name x y } {
  place_macro -macro_name [rtm_macro $name] -location [list $x $y] -orientation R0
}

set delay_ram {u_delay.u_ram.g_macro.g_row[%d].g_col[%d].g_128x64.u_macro}
set out_ram {u_out_fifo.g_ram.u_ram.g_macro.g_row[0].g_col[%d].g_128x64.u_macro}

lassign [rtm_master_size $block {g_stage[0].u_stage}] stage_w stage_h
lassign [rtm_master_size $block [format $delay_ram 0 0]] ram_w ram_h

# Count the delay rows and the output FIFO columns
set parts 0
while { [$block findInst [rtm_macro [format $delay_ram $parts 0]]] != "NULL" } {
  incr parts
}
set out_cols 0
while { [$block findInst [rtm_macro [format $out_ram $out_cols]]] != "NULL" } {
  incr out_cols
}

# Spread the columns evenly and keep a margin above and below the rows
set margin 15
set ram_gap 12
set pitch_x [expr { ($core_w - 4 * $stage_w) / 5.0 }]
set row_y [list [expr { $core_y0 + $margin }] [expr { $core_y0 + $core_h - $margin - $stage_h }]]
set band [expr { [lindex $row_y 1] - [lindex $row_y 0] - $stage_h }]
if { $pitch_x < 20 || $band < 2 * ($margin + $ram_h) + ($out_cols > 0 ? $ram_h + 2 * $margin : 30) } {
  error "chain_macros.tcl: the core ($core_w x $core_h um) is too small for the stage loop"
}
if { $parts * $ram_w + ($parts - 1) * $ram_gap > $stage_w } {
  error "chain_macros.tcl: $parts delay macros do not fit beside a stage"
}

for { set stage 0 } { $stage < 8 } { incr stage } {
  set column [expr { $stage < 4 ? $stage : 7 - $stage }]
  set row [expr { $stage < 4 ? 0 : 1 }]
  set x [expr { $core_x0 + $pitch_x + $column * ($stage_w + $pitch_x) }]
  set y [lindex $row_y $row]
  rtm_place "g_stage\[$stage\].u_stage" $x $y

  # Centre the stage's delay macros under or over it
  set ram_x [expr { $x + ($stage_w - $parts * $ram_w - ($parts - 1) * $ram_gap) / 2.0 }]
  set ram_y [expr { $row == 0 ? $y + $stage_h + $margin : $y - $margin - $ram_h }]
  for { set part 0 } { $part < $parts } { incr part } {
    rtm_place [format $delay_ram $part $stage] [expr { $ram_x + $part * ($ram_w + $ram_gap) }] $ram_y
  }
}

# Put the output FIFO macros at the left end of the band
set out_y [expr { [lindex $row_y 0] + $stage_h + ($band - $ram_h) / 2.0 }]
for { set col 0 } { $col < $out_cols } { incr col } {
  rtm_place [format $out_ram $col] [expr { $core_x0 + $pitch_x + $col * ($ram_w + $ram_gap) }] $out_y
}

# Stop if the macro placer would be left any macro
foreach inst [$block getInsts] {
  if { [$inst isBlock] && ![$inst isPlaced] } {
    error "chain_macros.tcl: macro [$inst getName] is not placed"
  }
}
