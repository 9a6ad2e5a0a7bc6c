# Leaf loads behind the input ports of each unit

set top $::env(RTM_TOP)
set out_dir $::env(RTM_OUT)
set unit $::env(RTM_UNIT)
set start [clock seconds]

# Read the views and the netlists that the timing run reads
foreach lef $::env(RTM_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(RTM_STD_LIBS) $::env(RTM_MACRO_LIBS)] {
  read_liberty $lib
}
proc read_list {path} {
  set file [open $path r]
  set names [split [string trim [read $file]] "\n"]
  close $file
  return $names
}
foreach module [read_list $out_dir/modules.txt] {
  if {[file exists $out_dir/modules/$module.buffered.v]} {
    read_verilog $out_dir/modules/$module.buffered.v
  } else {
    read_verilog $out_dir/modules/$module.v
  }
}

# Link hierarchically, so that the unit ports remain pins. The timing run links
# flat, because the hierarchical repair adds and removes unit ports.
link_design -hier $top
puts "sta: $unit linked with its hierarchy"

# Collect the leaf loads on the net inside the unit of every input bit, and
# inside the units it holds. The flat net is not used, because two ports of a
# unit can share one net outside it.
proc inside_loads {pin} {
  set loads {}
  set term [$pin term]
  if {$term eq "NULL" || [$term net] eq "NULL"} {
    return $loads
  }
  set iterator [[$term net] pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_hierarchical]} {
      if {[get_property $other direction] eq "input"} {
        lappend loads {*}[inside_loads $other]
      }
    } elseif {[$other is_load]} {
      lappend loads [get_full_name $other]
    }
  }
  $iterator finish
  return $loads
}

set file [open $out_dir/unit_pins.txt.part w]
set bus_count 0
foreach line [read_list $out_dir/instances.txt] {
  if {$line eq ""} {
    continue
  }
  set instance [string map {\\ ""} [lindex $line 0]]
  if {[string first "/" $instance] >= 0} {
    continue
  }
  set buses [dict create]
  foreach pin [get_pins -of_objects [get_cells $instance] -filter "direction == input"] {
    set bus [regsub {\[[0-9]+\]$} [get_property $pin name] ""]
    if {$bus ne "clk"} {
      dict lappend buses $bus {*}[inside_loads $pin]
    }
  }
  dict for {bus loads} $buses {
    puts $file [list $instance $bus [lsort -unique $loads]]
    incr bus_count
  }
}

# Rename the list only once it is complete
close $file
file rename -force $out_dir/unit_pins.txt.part $out_dir/unit_pins.txt
puts "sta: $unit leaf loads of $bus_count unit input buses listed in [expr {[clock seconds] - $start}] s"
