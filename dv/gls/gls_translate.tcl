# Simulation netlist from the liberty functions

yosys -import

set netlist $::env(RTM_NETLIST)
set out_dir $::env(RTM_OUT)
set std_libs $::env(RTM_STD_LIBS)
set macro_libs $::env(RTM_MACRO_LIBS)
set top rtm_top

proc count {pattern} {
  regexp {([0-9]+) objects} [tee -q -s result.string select -count {*}$pattern] -> number
  return $number
}

# Read the macros as black boxes and every cell as its logic function. The clock
# gates have no function that Yosys reads, so cells without one are skipped and
# the netlist is checked for clock gates below.
foreach lib $macro_libs {
  read_liberty -lib $lib
}
foreach lib $std_libs {
  read_liberty -ignore_miss_dir -ignore_miss_func $lib
}

# Read the netlist and list its own modules
set file [open $netlist r]
set units [lsort -unique [regexp -all -inline -line {^module ([A-Za-z0-9_]+)\(} [read $file]]]
close $file
set units [lsearch -all -inline -not -regexp $units {^module }]
read_verilog $netlist
hierarchy -check -top $top

# Take the local cell counts of the synthesis statistics
set stat [open [file join [file dirname $netlist] stat.txt] r]
set module ""
foreach line [split [read $stat] "\n"] {
  if {[regexp {^=== (.+) ===} $line -> module]} {
    continue
  }
  if {$module ne "" && $module ne "design hierarchy" && [regexp {^\s*([0-9]+)\s.*\scells$} $line -> number]} {
    set stat_cells($module) $number
  }
}
close $stat

# Count the cells, flops and macros of every module before the translation
array set before {}
foreach unit $units {
  set before($unit) [list [count $unit/t:*_ASAP7_75t_*] [count $unit/t:DFF*_ASAP7_75t_*] \
    [count $unit/t:fake*] [count $unit/t:rtm_*]]
  lassign $before($unit) cells flops macros instances
  if {![info exists stat_cells($unit)] || $stat_cells($unit) != $cells + $macros} {
    error "gls: $unit holds $cells cells and $macros macros, the statistics of the netlist do not agree"
  }
}

# Replace every cell by its function and keep the netlist modules
select -assert-none t:ICG*
foreach unit $units {
  setattr -mod -set keep_hierarchy 1 $unit
}
flatten
hierarchy -top $top
select -assert-none t:*_ASAP7_75t_*

# Drop the unused inverted flop outputs of the cell models
opt_clean -purge

# Check that every flop, macro and unit instance is still there
set report [open $out_dir/translate.txt w]
set total_cells 0
set total_gates 0
foreach unit $units {
  lassign $before($unit) cells flops macros instances
  set gates [count $unit/t:\$_*]
  set after_flops [count $unit/t:\$_DFF_*]
  set after_macros [count $unit/t:fake*]
  set after_instances [count $unit/t:rtm_*]
  if {$after_flops != $flops || $after_macros != $macros || $after_instances != $instances} {
    error "gls: $unit had $flops flops, $macros macros and $instances units, and has $after_flops, $after_macros and $after_instances after the translation"
  }
  puts $report [format "%-16s %7d cells into %7d gates, %6d flops, %3d macros" $unit $cells $gates $flops $macros]
  incr total_cells $cells
  incr total_gates $gates
}
puts $report [format "%-16s %7d cells into %7d gates" all $total_cells $total_gates]
puts $report "cell and macro counts agree with the synthesis statistics, every flop, macro and unit kept"
close $report

# Give the inner nets short names to keep the files small
yosys rename -hide w:*

# Write one file a module, so that Verilator reads only the modules it builds
file mkdir $out_dir/modules
foreach unit $units {
  select $unit
  write_verilog -noattr -selected $out_dir/modules/$unit.v
  select -clear
}
puts "gls: translated [llength $units] modules into $out_dir/modules"
