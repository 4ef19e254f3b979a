# Port delays of one unit alone, from unit_budgets.txt (ps)
#
# The table holds one time per port, generated from a timing of the whole reduced netlist with
# every unit's ports kept. There each border bit gets the arrival of its signal plus half the
# slack of the worst path through it. The receiving unit's input gets that time as input delay
# and the driving unit's output the period less it, so the two sides of a border add up to one
# period at most. A bus takes the latest time of its bits as an input and the earliest as an
# output, and a module with several instances does the same over them. A port that no timed
# path reaches, such as the synchronized reset, is split in half. Hold budgets are the same on
# every port.
#
# Extra arguments go to every set_input_delay and set_output_delay. After the clock tree,
# port_latency.tcl passes -reference_pin, so that the delays count from the clock at a register.
proc shn_port_budgets {args} {
  set input_min 50.0
  set output_min 0.0
  set clock_period [get_property [get_clocks clk_i] period]

  # Ports of this unit, grouped by time. A bus name stands for every bit.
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

  # Setup
  foreach time [array names input_ports] {
    set_input_delay -max $time -clock clk_i {*}$args [get_ports $input_ports($time)]
  }
  foreach time [array names output_ports] {
    set_output_delay -max $time -clock clk_i {*}$args [get_ports $output_ports($time)]
  }

  # Hold
  set_input_delay -min $input_min -clock clk_i {*}$args [all_inputs -no_clocks]
  set_output_delay -min $output_min -clock clk_i {*}$args [all_outputs]
}
