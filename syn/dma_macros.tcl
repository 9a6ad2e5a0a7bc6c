# Block placement of the DMA unit

# Place the channel blocks in three rows of four. Every pin of a channel
# block is on its top or bottom edge, so the rows are apart by a channel for
# those pins and the columns only by a narrow gap. Read channels take the
# left two columns and write channels the right two, and the middle slot of
# the third column stays free for the logic between the halves.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

# Size the gaps
set column_gap [expr { round(6.0 * $dbu) }]
set channel [expr { round(36.0 * $dbu) }]

# Keep the M5 pins of every block on the M5 tracks of the parent, and the
# rows on the site grid
set m5_pitch [expr { round(0.048 * $dbu) }]
set m5_offset [expr { round(0.012 * $dbu) }]
set row_snap [expr { round(2.16 * $dbu) }]
set site_h [expr { round(0.27 * $dbu) }]

# Find a block by its netlist name, which keeps the escaped brackets
proc rtm_block { block name } {
  set inst [$block findInst [string map {[ \\[ ] \\]} $name]]
  if { $inst == "NULL" } {
    error "dma_macros.tcl: no instance $name"
  }
  return $inst
}

# List the slots by column, bottom row first. Each block is turned so that
# its control pins (the left part of its bottom edge) face a channel and the
# inner column of its half, which keeps the issue request and grant of every
# channel short.
set columns {
  {{g_rd[2].u_chan R180} {g_rd[1].u_chan R180} {g_rd[0].u_chan MY}}
  {{g_rd[5].u_chan MX} {g_rd[3].u_chan MX} {g_rd[4].u_chan R0}}
  {{g_wr[0].u_chan R180} {} {g_wr[1].u_chan MY}}
  {{g_wr[4].u_chan MX} {g_wr[3].u_chan R0} {g_wr[2].u_chan R0}}
}

# Size the columns and rows by their largest block
set column_w {}
set row_h {0 0 0}
foreach column $columns {
  set width 0
  set row 0
  foreach slot $column {
    if { $slot ne "" } {
      set master [[rtm_block $block [lindex $slot 0]] getMaster]
      set width [expr { max($width, [$master getWidth]) }]
      lset row_h $row [expr { max([lindex $row_h $row], [$master getHeight]) }]
    }
    incr row
  }
  lappend column_w $width
}
set total_w [expr { [tcl::mathop::+ {*}$column_w] + 3 * $column_gap }]
set total_h [expr { [tcl::mathop::+ {*}$row_h] + 2 * $channel }]
set margin_x [expr { ([$core dx] - $total_w) / 2 }]
set margin_y [expr { ([$core dy] - $total_h) / 2 }]
if { $margin_x < 4 * $dbu || $margin_y < 16 * $dbu } {
  error "dma_macros.tcl: the core ([$core dx] x [$core dy] dbu) is too small for the blocks"
}

# Centre the grid on the core
set x [expr { [$core xMin] + $margin_x }]
set index 0
foreach column $columns {
  set width [lindex $column_w $index]
  set y [expr { [$core yMin] + $margin_y }]
  set y [expr { ($y / $row_snap) * $row_snap }]
  set row 0
  foreach slot $column {
    set height [lindex $row_h $row]
    if { $slot ne "" } {
      lassign $slot name orientation
      set inst [rtm_block $block $name]
      set master [$inst getMaster]
      set block_w [$master getWidth]
      set block_h [$master getHeight]

      # Align the block with the inner column of its half
      if { $index == 0 || $index == 2 } {
        set block_x [expr { $x + $width - $block_w }]
      } else {
        set block_x $x
      }
      set block_y [expr { $y + (($height - $block_h) / 2 / $site_h) * $site_h }]

      # Snap the right edge of a mirrored block, whose pins lie at width - x
      if { $orientation eq "MY" || $orientation eq "R180" } {
        set right [expr { $block_x + $block_w }]
        set right [expr { (($right - 2 * $m5_offset) / $m5_pitch) * $m5_pitch + 2 * $m5_offset }]
        set block_x [expr { $right - $block_w }]
      } else {
        set block_x [expr { ($block_x / $m5_pitch) * $m5_pitch }]
      }

      set location [list [expr { double($block_x) / $dbu }] [expr { double($block_y) / $dbu }]]
      puts "dma_macros.tcl: $name at $location $orientation"
      place_macro -macro_name [$inst getName] -location $location -orientation $orientation
    }
    set y [expr { (($y + $height + $channel + $row_snap - 1) / $row_snap) * $row_snap }]
    incr row
  }
  set x [expr { $x + $width + $column_gap }]
  incr index
}

# Stop if the macro placer would be left any macro
foreach inst [$block getInsts] {
  if { [$inst isBlock] && ![$inst isPlaced] } {
    error "dma_macros.tcl: macro [$inst getName] is not placed"
  }
}
