# Buffer one kept module alone, as the layout flow would, and write it back

set out_dir $::env(RTM_OUT)
set module $::env(RTM_MODULE)

foreach lef $::env(RTM_LEFS) {
  read_lef $lef
}
foreach lib [concat $::env(RTM_STD_LIBS) $::env(RTM_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out_dir/modules/$module.v
link_design $module
read_sdc $::env(RTM_SDC)
set_dont_use [get_lib_cells $::env(RTM_DONT_USE)]

# Rebuild the buffering without wires, the reset included
set start [clock seconds]
remove_buffers
repair_design -pre_placement
write_verilog $out_dir/modules/$module.buffered.v
puts "sta: $module buffered in [expr {[clock seconds] - $start}] s"
