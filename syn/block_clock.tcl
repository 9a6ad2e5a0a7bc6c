# Early clock taps of the hard blocks

# The flow's clock tree synthesis treats the clock pin of a hard block as a
# sink like a register, so a block's registers are clocked its own insertion
# delay (about 700 ps in the solver's chain) after the registers of the
# parent. This step, run after the clock tree is built and before its timing
# repair, feeds each block in RTM_CLOCK_BLOCKS from a net of the tree that is
# that much earlier. The insertion delay is the middle of the block's clock
# tree path in its slow-corner model (RTM_CLOCK_BLOCK_LIBS).

set ::rtm_clock_tolerance 15.0
set ::rtm_clock_spacing 80.0

# Read the clock tree path of a block from its Liberty model
proc rtm_clock_tree_path { lib_file } {
  set channel [open $lib_file r]
  set values {}
  set type ""
  while { [gets $channel line] >= 0 } {
    if { [regexp {timing_type\s*:\s*"?(min|max)_clock_tree_path} $line -> type] } {
      continue
    }
    if { $type ne "" && [regexp {values\s*\(\s*"([^"]+)"} $line -> numbers] } {
      foreach value [split $numbers ", "] {
        if { $value ne "" } {
          lappend values $value
        }
      }
      set type ""
    }
  }
  close $channel
  if { [llength $values] < 2 } {
    error "block_clock.tcl: no clock tree path in $lib_file"
  }
  return [list [tcl::mathfunc::min {*}$values] [tcl::mathfunc::max {*}$values]]
}

proc rtm_arrival { pin_name } {
  set value [get_property [get_pins $pin_name] arrival_max_rise]
  if { $value eq "" || $value eq "INF" || $value eq "-INF" } {
    error "block_clock.tcl: no arrival at $pin_name"
  }
  return $value
}

proc rtm_center { object } {
  set box [$object getBBox]
  return [list [expr { ([$box xMin] + [$box xMax]) / 2 }] [expr { ([$box yMin] + [$box yMax]) / 2 }]]
}

proc rtm_iterm_center { iterm } {
  set box [$iterm getBBox]
  return [list [expr { ([$box xMin] + [$box xMax]) / 2 }] [expr { ([$box yMin] + [$box yMax]) / 2 }]]
}

proc rtm_output_iterm { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] } {
      return $iterm
    }
  }
  return "NULL"
}

proc rtm_input_iterm { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] } {
      return $iterm
    }
  }
  return "NULL"
}

# Collect the nets of the clock tree from the clock port through its
# buffers and inverters, each with its driver and the driver's arrival
proc rtm_tree_nets { block } {
  set port [$block findBTerm clk]
  if { $port == "NULL" } {
    error "block_clock.tcl: no clock port clk"
  }
  set queue [list [$port getNet]]
  set nets [list [list [$port getNet] $port 0.0]]
  while { [llength $queue] > 0 } {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    foreach iterm [$net getITerms] {
      if { ![$iterm isInputSignal] } {
        continue
      }
      set inst [$iterm getInst]
      set master [$inst getMaster]
      if { [$master isBlock] || [$master isSequential] } {
        continue
      }
      if { ![string match BUF* [$master getName]] && ![string match INV* [$master getName]] } {
        continue
      }
      set out [rtm_output_iterm $inst]
      if { $out == "NULL" || [$out getNet] == "NULL" } {
        continue
      }
      if { [string match INV* [$master getName]] } {
        continue
      }
      lappend queue [$out getNet]
      if { ![string match rtm_clock_* [$inst getName]] } {
        lappend nets [list [$out getNet] $inst [rtm_arrival [$inst getName]/[[$out getMTerm] getName]]]
      }
    }
  }
  return $nets
}

# Delete a buffer of the tree that drives nothing, and then its driver if
# that is left without loads as well
proc rtm_prune { block net } {
  while { $net != "NULL" } {
    set driver "NULL"
    set loads 0
    foreach iterm [$net getITerms] {
      if { [$iterm isOutputSignal] } {
        set driver [$iterm getInst]
      } else {
        incr loads
      }
    }
    if { $loads > 0 || [llength [$net getBTerms]] > 0 || $driver == "NULL" } {
      return
    }
    set next [[rtm_input_iterm $driver] getNet]
    odb::dbInst_destroy $driver
    odb::dbNet_destroy $net
    set net $next
  }
}

# Put a buffer in front of one load of a net
proc rtm_buffer { block buffer_cell name net load x y } {
  set master [[ord::get_db] findMaster $buffer_cell]
  set inst [odb::dbInst_create $block $master $name]
  set out [odb::dbNet_create $block ${name}_net]
  $out setSigType CLOCK
  $load disconnect
  $load connect $out
  [$inst findITerm Y] connect $out
  [$inst findITerm A] connect $net
  set dbu [$block getDbUnitsPerMicron]
  $inst setLocation [expr { int($x * $dbu) }] [expr { int($y * $dbu) }]
  $inst setPlacementStatus PLACED
  return $inst
}

# Buffer the wire from a tree net to a block's clock pin, one buffer every
# rtm_clock_spacing um along the line from the net's driver to the pin
proc rtm_tap { block tap iterm buffer_cell tag } {
  global rtm_clock_spacing
  set dbu [$block getDbUnitsPerMicron]
  lassign [rtm_center [lindex $tap 1]] x0 y0
  lassign [rtm_iterm_center $iterm] x1 y1
  set length [expr { (abs($x1 - $x0) + abs($y1 - $y0)) / double($dbu) }]
  set count [expr { max(1, int(ceil($length / $rtm_clock_spacing))) }]

  set old [$iterm getNet]
  $iterm disconnect
  $iterm connect [lindex $tap 0]
  rtm_prune $block $old

  # Place the buffers from the pin back to the tap
  set load $iterm
  set buffers {}
  for { set index 0 } { $index < $count } { incr index } {
    set fraction [expr { 1.0 - double($index) / $count }]
    set x [expr { ($x0 + ($x1 - $x0) * $fraction) / double($dbu) }]
    set y [expr { ($y0 + ($y1 - $y0) * $fraction) / double($dbu) }]
    set inst [rtm_buffer $block $buffer_cell ${tag}_buf$index [lindex $tap 0] $load $x $y]
    set load [$inst findITerm A]
    lappend buffers $inst
  }
  return $buffers
}

# Take the buffers of a tap out again and leave the pin on the tap net
proc rtm_untap { block iterm tap buffers } {
  $iterm disconnect
  foreach inst $buffers {
    set net [[$inst findITerm Y] getNet]
    odb::dbInst_destroy $inst
    odb::dbNet_destroy $net
  }
  $iterm connect [lindex $tap 0]
}

# Pad a block's clock pin with one buffer beside it
proc rtm_pad { block iterm buffer_cell name } {
  set dbu [$block getDbUnitsPerMicron]
  lassign [rtm_iterm_center $iterm] x y
  rtm_buffer $block $buffer_cell $name [$iterm getNet] $iterm \
    [expr { $x / double($dbu) - 5.0 }] [expr { $y / double($dbu) }]
}

# Pick the tree net whose driver, with the buffered wire to the pin, comes
# closest below the target
proc rtm_pick { block nets iterm target per_um skip } {
  set dbu [$block getDbUnitsPerMicron]
  lassign [rtm_iterm_center $iterm] x1 y1
  set best {}
  set best_estimate -1e9
  foreach tap $nets {
    if { [lsearch -exact $skip [[lindex $tap 0] getName]] >= 0 } {
      continue
    }
    lassign [rtm_center [lindex $tap 1]] x0 y0
    set length [expr { (abs($x1 - $x0) + abs($y1 - $y0)) / double($dbu) }]
    set estimate [expr { [lindex $tap 2] + $per_um * $length }]
    if { $estimate <= $target && $estimate > $best_estimate } {
      set best $tap
      set best_estimate $estimate
    }
  }
  if { $best eq {} } {
    foreach tap $nets {
      lassign [rtm_center [lindex $tap 1]] x0 y0
      set length [expr { (abs($x1 - $x0) + abs($y1 - $y0)) / double($dbu) }]
      set estimate [expr { [lindex $tap 2] + $per_um * $length }]
      if { $best eq {} || $estimate < $best_estimate } {
        set best $tap
        set best_estimate $estimate
      }
    }
  }
  return [list $best $best_estimate]
}

proc rtm_median { values } {
  set sorted [lsort -real $values]
  return [lindex $sorted [expr { [llength $sorted] / 2 }]]
}

# Clock each block early by its insertion delay
proc rtm_block_clock { } {
  global rtm_clock_tolerance
  set block [ord::get_db_block]
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement

  set arrivals {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
      lappend arrivals [get_property $pin arrival_max_rise]
    }
  }
  if { [llength $arrivals] == 0 } {
    error "block_clock.tcl: no flip-flop in the parent"
  }
  set register_median [rtm_median $arrivals]
  set per_um 1.0
  puts "block_clock: [llength $arrivals] flip-flops, clock arrival [format %.1f [tcl::mathfunc::min {*}$arrivals]] to [format %.1f [tcl::mathfunc::max {*}$arrivals]] ps, median [format %.1f $register_median] ps"

  set nets [rtm_tree_nets $block]
  set counts [dict create]
  foreach tap [lrange $nets 1 end] {
    dict incr counts [[[lindex $tap 1] getMaster] getName]
  }
  set buffer_cell [lindex [lsort -stride 2 -index 1 -integer -decreasing $counts] 0]
  puts "block_clock: [llength $nets] nets in the clock tree, buffer $buffer_cell"

  foreach master_name $::env(RTM_CLOCK_BLOCKS) lib_file $::env(RTM_CLOCK_BLOCK_LIBS) {
    lassign [rtm_clock_tree_path $lib_file] low high
    set insertion [expr { ($low + $high) / 2.0 }]
    set target [expr { $register_median - $insertion }]
    puts "block_clock: $master_name clock tree path $low to $high ps, target at its pin [format %.1f $target] ps"
    set index 0
    foreach inst [$block getInsts] {
      if { [[$inst getMaster] getName] ne $master_name } {
        continue
      }
      set iterm [$inst findITerm clk]
      set pin_name [$inst getName]/clk
      set before [rtm_arrival $pin_name]
      set tag rtm_clock_[string map {\\ {} . _ / _ [ _ ] _} [$inst getName]]
      set skip {}
      for { set attempt 0 } { $attempt < 4 } { incr attempt } {
        set nets [rtm_tree_nets $block]
        lassign [rtm_pick $block $nets $iterm $target $per_um $skip] tap estimate
        set buffers [rtm_tap $block $tap $iterm $buffer_cell ${tag}_$attempt]
        estimate_parasitics -placement
        set reached [rtm_arrival $pin_name]
        puts "block_clock: [$inst getName] tapped at [[lindex $tap 1] getName] ([format %.1f [lindex $tap 2]] ps) through [llength $buffers] buffers, [format %.1f $reached] ps, estimate [format %.1f $estimate] ps"

        # Learn the delay of the buffered wire
        lassign [rtm_center [lindex $tap 1]] x0 y0
        lassign [rtm_iterm_center $iterm] x1 y1
        set length [expr { (abs($x1 - $x0) + abs($y1 - $y0)) / double([$block getDbUnitsPerMicron]) }]
        if { $length > 20 } {
          set per_um [expr { ($reached - [lindex $tap 2]) / $length }]
        }
        if { $reached <= $target + $rtm_clock_tolerance } {
          break
        }

        # Too late: take an earlier net
        lappend skip [[lindex $tap 0] getName]
        rtm_untap $block $iterm $tap $buffers
        estimate_parasitics -placement
      }
      if { $reached > $target + $rtm_clock_tolerance } {
        puts "block_clock: [$inst getName] reached at [format %.1f $reached] ps, later than its target"
      }

      # Pad up to the target
      set pad 0
      while { $reached < $target - $rtm_clock_tolerance && $pad < 40 } {
        rtm_pad $block $iterm $buffer_cell ${tag}_pad$pad
        estimate_parasitics -placement
        set reached [rtm_arrival $pin_name]
        incr pad
      }
      puts "block_clock: [$inst getName] clock pin from [format %.1f $before] ps to [format %.1f $reached] ps ($pad delay buffers)"
      incr index
    }
    if { $index == 0 } {
      error "block_clock.tcl: no instance of $master_name"
    }
  }

  # Legalize the new buffers, then repair as the clock tree step would
  detailed_placement
  estimate_parasitics -placement
  repair_timing_helper
  detailed_placement
  check_placement -verbose
  foreach inst [$block getInsts] {
    if { [lsearch -exact $::env(RTM_CLOCK_BLOCKS) [[$inst getMaster] getName]] >= 0 } {
      set pin [get_pins [$inst getName]/clk]
      puts "block_clock: [$inst getName] clock pin at [format %.1f [get_property $pin arrival_max_rise]] ps (slow), [format %.1f [get_property $pin arrival_min_rise]] ps (fast)"
    }
  }
}

rtm_block_clock
