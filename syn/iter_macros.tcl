# Macro placement of the solver

# Stack the two chain blocks at the right side of the core, chain 0 below,
# so that their ports on the left face a column for the logic of rtm_iter.
# The macros of the pair FIFOs sit in that column, level with chain 0.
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

proc rtm_place { name x y } {
  place_macro -macro_name [rtm_macro $name] -location [list $x $y] -orientation R0
}

set chains {u_chain0 g_two.u_chain1}
set pair_ram {g_two.u_pair%d.g_bank[%d].u_fifo.g_ram.u_ram.g_macro.g_row[0].g_col[%d].g_128x64.u_macro}

lassign [rtm_master_size $block [lindex $chains 0]] chain_w chain_h

# Leave a margin at the right, top and bottom and the column at the left
set margin 15
set chain_x [expr { $core_x0 + $core_w - $margin - $chain_w }]
set column_w [expr { $chain_x - $core_x0 }]
set gap [expr { $core_h - 2 * $margin - 2 * $chain_h }]
if { $column_w < 60 || $gap < 20 } {
  error "iter_macros.tcl: the core ($core_w x $core_h um) is too small for the two chains"
}

rtm_place [lindex $chains 0] $chain_x [expr { $core_y0 + $margin }]
rtm_place [lindex $chains 1] $chain_x [expr { $core_y0 + $core_h - $margin - $chain_h }]

# Place the pair macros in rows of two, in the middle of the column
set rams {}
foreach pair {0 1} {
  foreach bank {0 1} {
    for { set col 0 } { [$block findInst [rtm_macro [format $pair_ram $pair $bank $col]]] != "NULL" } { incr col } {
      lappend rams [format $pair_ram $pair $bank $col]
    }
  }
}
if { [llength $rams] > 0 } {
  lassign [rtm_master_size $block [lindex $rams 0]] ram_w ram_h
  set ram_gap 12
  set ram_x [expr { $core_x0 + ($column_w - 2 * $ram_w - $ram_gap) / 2.0 }]
  set ram_y [expr { $core_y0 + $margin + ($chain_h - 2 * $ram_h - $ram_gap) / 2.0 }]
  set index 0
  foreach ram $rams {
    set x [expr { $ram_x + ($index % 2) * ($ram_w + $ram_gap) }]
    set y [expr { $ram_y + ($index / 2) * ($ram_h + $ram_gap) }]
    rtm_place $ram $x $y
    incr index
  }
}

# Stop if the macro placer would be left any macro
foreach inst [$block getInsts] {
  if { [$inst isBlock] && ![$inst isPlaced] } {
    error "iter_macros.tcl: macro [$inst getName] is not placed"
  }
}
