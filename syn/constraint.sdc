# Timing constraints of nbk_chip and of its units, one 64 MHz core clock

set clk_period 15.625

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# Port budget
# Inputs arrive between 0.5 ns and 3.0 ns after the clock edge. Outputs must
# settle 3.0 ns before the next edge and may change right after this one.
set input_max 3.0
set input_min 0.5
set output_max 3.0
set output_min 0.0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]

# Asynchronous inputs
# rst_n only reaches the reset synchronizer, which asserts at once and
# releases on the clock. disc and link_rx are sampled by two-flop
# synchronizers. Paths from these pins to the first stage are never timed.
# A unit laid out alone may lack these pins.
set reset_pins [get_ports -quiet rst_n]
set async_pins [get_ports -quiet {disc link_rx}]
set first_stages [get_cells -quiet -hierarchical *sync_meta_reg*]
if {[llength $reset_pins] > 0} {
  set_false_path -from $reset_pins
}
if {[llength $async_pins] > 0 && [llength $first_stages] > 0} {
  set_false_path -from $async_pins -to $first_stages
}
