# Serchio-HNF timing constraints (ASAP7, times in ps), for the top and for each unit alone

set clock_period 2500.0
set top_input_max 500.0
set top_output_max 500.0
set input_min 50.0
set output_min 0.0

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 25.0 [get_clocks clk_i]

# Fan-out limit. Synthesis builds buffer trees only under a limit on the design, and without one
# a unit's output that feeds all 64 tracker entries was left to a single small driver, which the
# timing of the whole netlist with the unit ports kept saw as more than 2 ns late.
set_max_fanout 24 [current_design]

# Port budgets. The top's own pins leave 500 ps to the outside on each side, inputs change 50 ps
# after the clock at the earliest and outputs may change right after it. A unit alone takes its
# budgets from unit_budgets.txt (port_budgets.tcl).
if {$::env(DESIGN_NAME) eq "shn_hnf_top"} {
  set_input_delay -max $top_input_max -clock clk_i [all_inputs -no_clocks]
  set_output_delay -max $top_output_max -clock clk_i [all_outputs]
  set_input_delay -min $input_min -clock clk_i [all_inputs -no_clocks]
  set_output_delay -min $output_min -clock clk_i [all_outputs]
} else {
  source $::env(SHN_PORT_BUDGETS)
  shn_port_budgets
}

# At the top and in the reset synchronizer, rst_ni only clears the synchronizer, whose release
# is synchronous, so the path from the port is asynchronous. Every other unit gets the
# synchronized reset on rst_ni, and its recovery and removal are timed from the port delays.
if {$::env(DESIGN_NAME) in {shn_hnf_top shn_rst_sync}} {
  set_false_path -from [get_ports rst_ni]
}

# The clock gate's output is the unit clock, whose delay the receiving unit sees as clock
# latency, so the paths from the gate's latch through the AND to it are not data paths.
if {$::env(DESIGN_NAME) eq "shn_clk_gate"} {
  set_false_path -to [get_ports clk_o]
}

# The internal reset net is not buffered until placement, so only data pins are timed
# before it. The layout times the reset pins again before the clock tree (time_resets.tcl).
# The clock gate has no such pins, and an empty list is an error.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}

# The inbound flit-pending inputs reach qactive_o through an OR at the top, so that they wake a
# node whose clock is stopped. These are not one-cycle paths, because the system controller
# synchronizes qactive_o and a wake-up has no capturing edge in the node. We hold them to two
# clock periods, port delays included, so that the wake-up stays prompt.
if {$::env(DESIGN_NAME) eq "shn_hnf_top"} {
  set_max_delay [expr {2 * $clock_period}] \
    -from [get_ports {req_flitpend_i rsp_in_flitpend_i dat_in_flitpend_i mem_rsp_in_flitpend_i mem_dat_in_flitpend_i}] \
    -to [get_ports qactive_o]
}
