# Serchio-HNF timing constraints (ASAP7, times in ps)

set clock_period 2500.0
set input_max 500.0
set output_max 500.0
set input_min 50.0
set output_min 0.0

# Clocks
# The port delays count from a virtual clock of the same period, which the layout gives the
# latency of our own tree. Timed from the clock port, every port would lose the tree's delay
# (about 1 ns) on one check, the outputs on setup and the inputs on hold.
create_clock -name clk_i -period $clock_period [get_ports clk_i]
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 25.0 [get_clocks {clk_i clk_ports}]

# Synthesis builds buffer trees only under a fan-out limit on the design. Without one, a unit
# output that feeds all 64 tracker entries was left to a single small driver.
set_max_fanout 24 [current_design]

# Ports
# The pins leave 500 ps to the outside on each side. Inputs change 50 ps after the clock at the
# earliest, and outputs may change right after it.
set_input_delay -max $input_max -clock clk_ports [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_input_delay -min $input_min -clock clk_ports [all_inputs -no_clocks]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# Port load and drive
# Each output drives a short wire to a register of the mesh stop or memory partner, about 20 um
# of wire and one flop input, so we load it with 5 fF. Each input comes from a partner's
# register through a four-times buffer, so its edge is as slow as the mesh would drive it.
set port_load 5.0
set_load $port_load [all_outputs]
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# rst_ni only clears the reset synchronizer, whose release is synchronous
set_false_path -from [get_ports rst_ni]

# The internal reset net is not buffered until placement, so only data pins are timed before
# it. The layout times the reset pins again before the clock tree (time_resets.tcl).
set_false_path -to [all_registers -async_pins]

# The inbound flit-pending inputs reach qactive_o through an OR, so that they wake a node whose
# clock is stopped. These are not one-cycle paths, because the system controller synchronizes
# qactive_o and a wake-up has no capturing edge in the node. We hold them to two clock periods,
# port delays included, so that the wake-up stays prompt.
set_max_delay [expr {2 * $clock_period}] \
  -from [get_ports {req_flitpend_i rsp_in_flitpend_i dat_in_flitpend_i mem_rsp_in_flitpend_i mem_dat_in_flitpend_i}] \
  -to [get_ports qactive_o]
