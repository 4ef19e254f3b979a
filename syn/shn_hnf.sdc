# Serchio-HNF timing constraints (ASAP7, times in ps), for the top and for each unit alone

set clock_period 2500.0
set top_input_max 500.0
set top_output_max 500.0
set input_min 50.0
set output_min 0.0

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 25.0 [get_clocks clk_i]

# A unit's port delays refer to a virtual clock of the same period. After the unit's own clock
# tree, port_latency.tcl gives it the latency that the unit's registers see, as a top-level tree
# that balances every unit's insertion delay would. Until then both clocks are ideal and equal.
if {$::env(DESIGN_NAME) eq "shn_hnf_top"} {
  set port_clock clk_i
} else {
  set port_clock clk_ports
  create_clock -name $port_clock -period $clock_period
  set_clock_uncertainty 25.0 [get_clocks $port_clock]
}

# Fan-out limit. Synthesis builds buffer trees only under a limit on the design, and without one
# a unit's output that feeds all 64 tracker entries was left to a single small driver, which the
# timing of the whole netlist with the unit ports kept saw as more than 2 ns late.
set_max_fanout 24 [current_design]

# Port budgets. The top's own pins leave 500 ps to the outside on each side. A unit alone takes
# its budgets from unit_budgets.txt, which is generated from a timing of the whole reduced
# netlist with every unit's ports kept. There each border gets one time, the arrival of its
# signal plus half the slack of the worst path through it. The receiving unit's input gets that
# time as input delay and the driving unit's output the period less it, so the two sides of a
# border add up to exactly one period (a module with several instances takes the latest input
# and the earliest output of them, which adds up to less). A port that no timed path reaches,
# such as the synchronized reset, is split in half.
if {$::env(DESIGN_NAME) eq "shn_hnf_top"} {
  set_input_delay -max $top_input_max -clock clk_i [all_inputs -no_clocks]
  set_output_delay -max $top_output_max -clock clk_i [all_outputs]
} else {
  set budgets [open $::env(SHN_BUDGETS)]
  array set input_ports {}
  array set output_ports {}
  set found 0
  while {[gets $budgets line] >= 0} {
    lassign $line module port direction time
    if {$module ne $::env(DESIGN_NAME)} {
      continue
    }
    incr found
    if {$time eq "-"} {
      set time [expr {$clock_period / 2}]
    }
    if {$direction eq "input"} {
      lappend input_ports($time) $port
    } else {
      lappend output_ports([expr {$clock_period - $time}]) $port
    }
  }
  close $budgets
  if {$found == 0} {
    error "$::env(SHN_BUDGETS) has no budgets for $::env(DESIGN_NAME); generate it again from this netlist"
  }
  foreach time [array names input_ports] {
    set_input_delay -max $time -clock $port_clock [get_ports $input_ports($time)]
  }
  foreach time [array names output_ports] {
    set_output_delay -max $time -clock $port_clock [get_ports $output_ports($time)]
  }
}

# Hold budgets, the same on every port
set_input_delay -min $input_min -clock $port_clock [all_inputs -no_clocks]
set_output_delay -min $output_min -clock $port_clock [all_outputs]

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
