# Macro placement along the core sides

# Every platform RAM has its pins on its left edge. Place half of the macros
# in a column at the left side of the core, mirrored so that their pins face
# the core logic, and the other half at the right side unmirrored, so that
# no macro stands between the logic and the pins of another. Each column is
# abutted but for the halo and centred on the core.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_h [ord::dbu_to_microns [$core dy]]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Snap to a grid common to the rows and the M4 pin pitch
set snap_y 2.16
set snap_x 0.144
proc rtm_snap { value step } {
  return [expr { round($value / $step) * $step }]
}

set names {}
foreach inst [find_macros] {
  lappend names [$inst getName]
}
set names [lsort -dictionary $names]
set columns [list {} {}]
set index 0
foreach name $names {
  lset columns [expr { $index % 2 }] [concat [lindex $columns [expr { $index % 2 }]] [list $name]]
  incr index
}

# Stack each column from its lowest free row
foreach side {0 1} {
  set members [lindex $columns $side]
  set total 0.0
  foreach name $members {
    set master [[$block findInst $name] getMaster]
    set total [expr { $total + [ord::dbu_to_microns [$master getHeight]] + $halo_y }]
  }
  set total [expr { $total - $halo_y }]
  if { $total > $core_h } {
    error "edge_macros.tcl: the macros of one side ($total um) do not fit the core height ($core_h um)"
  }
  set y [rtm_snap [expr { $core_y0 + ($core_h - $total) / 2.0 }] $snap_y]
  foreach name $members {
    set master [[$block findInst $name] getMaster]
    set width [ord::dbu_to_microns [$master getWidth]]
    set height [ord::dbu_to_microns [$master getHeight]]
    if { $side == 0 } {
      set x [rtm_snap [expr { $core_x0 + 0.5 }] $snap_x]
      set orientation MY
    } else {
      set x [rtm_snap [expr { $core_x1 - 0.5 - $width }] $snap_x]
      set orientation R0
    }
    puts "edge_macros.tcl: $name at ($x, $y) $orientation"
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set y [rtm_snap [expr { $y + $height + $halo_y + $snap_y / 2.0 }] $snap_y]
  }
}
