# Serchio-HNF timing constraints (ASAP7, times in ps), for the top and for each unit alone

set clock_period 2500.0
set input_max 500.0
set input_min 50.0
set output_max 500.0
set output_min 0.0

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 25.0 [get_clocks clk_i]

# Ports
set_input_delay -max $input_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# At the top and in the reset synchronizer, rst_ni only clears the synchronizer, whose release
# is synchronous, so the path from the port is asynchronous. Every other unit gets the
# synchronized reset on rst_ni, and its recovery and removal are timed from the port delays.
if {$::env(DESIGN_NAME) in {shn_hnf_top shn_rst_sync}} {
  set_false_path -from [get_ports rst_ni]
}

# The internal reset net is not buffered until placement, so only data pins are timed
# before it. The layout times the reset pins again before the clock tree (time_resets.tcl).
# The clock gate has no such pins, and an empty list is an error.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
