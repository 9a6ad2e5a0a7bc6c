# Timing constraints of the core clock

set clk_period 1667
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Budget a quarter of the period outside the block on every port
set in_max [expr {0.25 * $clk_period}]
set in_min 50
set out_max [expr {0.25 * $clk_period}]
set out_min -20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]
