# Read the module netlists back, check the hierarchy and count the cells

source [file join [file dirname [info script]] synth_common.tcl]

read_cell_libs
foreach module [read_list $out_dir/modules.txt] {
  read_verilog $out_dir/modules/$module.v
}
hierarchy -check -top $top

# Report the cells of each module and of the whole hierarchy
set stat_libs {}
foreach lib [concat $std_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -o $out_dir/stat.txt stat -top $top {*}$stat_libs
tee -o $out_dir/stat.json stat -json -top $top {*}$stat_libs
tee -o $out_dir/check.txt check -mapped

# Write the linked hierarchy as one netlist, without the cell and macro modules
write_verilog -noattr $out_dir/netlist.v
puts "synth: $top linked from [llength [read_list $out_dir/modules.txt]] module netlists"

# List the modules without kept instances, which the timing run buffers one by one
set kept [read_list $out_dir/modules.txt]
set leaves [open $out_dir/leaves.txt w]
foreach module $kept {
  set parent 0
  foreach child $kept {
    if {$child ne $module} {
      regexp {([0-9]+) objects} [tee -q -s result.string select -count $module/t:$child] -> count
      if {$count > 0} {
        set parent 1
      }
    }
  }
  if {!$parent} {
    puts $leaves $module
  }
}
close $leaves
