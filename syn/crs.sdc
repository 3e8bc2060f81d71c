set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# port budgets
set input_max [expr {0.35 * $clock_period}]
set input_min 0.8
set output_max [expr {0.35 * $clock_period}]
set output_min 0.3

# every port but the clock, so that a new port cannot be left without delays
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk $outputs
set_output_delay -min $output_min -clock clk $outputs

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 $outputs

# time_sync is an asynchronous pulse, and its only reader is the first flop of its two-flop
# synchronizer, so no path from the port is timed; only crs_top and crs_timebase have the port
set sync_ports [get_ports -quiet time_sync]
if {[llength $sync_ports] > 0} {
  set_false_path -from $sync_ports
}
