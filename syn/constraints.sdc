# Timing constraints of the core clock

set clk_period 1667
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Every port is driven or taken by a register of a neighbouring unit on the
# same balanced clock tree. Its port delays are therefore taken from the clock
# edge at a register of this block (-reference_pin): before clock tree
# synthesis that is the ideal edge, after it the edge delayed by this block's
# insertion delay, as the neighbour's register sees it too.
set ref_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    set ref_pin $pin
    break
  }
}
if { $ref_pin eq "" } {
  error "constraints.sdc: the design has no flip-flop to take the port delays from"
}

# A quarter of the period outside the block on every port (maximum). The
# minimum input delay is the fastest clock-to-Q of a neighbouring register
# at the fast corner (about 40 ps) less a 20 ps skew budget between units.
# The minimum output delay is the hold time of the receiving register (up
# to 10 ps) plus the same 20 ps skew budget.
set in_max [expr {0.25 * $clk_period}]
set in_min 20
set out_max [expr {0.25 * $clk_period}]
set out_min -30

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max $in_max -clock clk -reference_pin $ref_pin $data_inputs
set_input_delay -min $in_min -clock clk -reference_pin $ref_pin $data_inputs
set_output_delay -max $out_max -clock clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $ref_pin [all_outputs]
