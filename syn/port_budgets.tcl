# Port delays of one unit alone, from its rows of unit_budgets.txt (ps)
#
# The table holds one time per port, or per bit range (name[hi:lo]) where a port's bits lie too
# far apart, from a timing of the whole reduced netlist with every unit's ports kept. The
# receiving unit's input takes that time as input delay and the driving unit's output the
# period less it, so the two sides of a border add up to one period at most. A port that no
# timed path reaches takes the table's untimed share on each side, which leaves a path from one
# such port to another most of the period. Hold budgets are the same on every port.
#
# Extra arguments go to every set_input_delay and set_output_delay. After the clock tree,
# port_latency.tcl passes -reference_pin, so that the delays count from the clock at a register.
proc shn_port_bits {port} {
  if {![regexp {^(.+)\[(\d+):(\d+)\]$} $port -> base first last]} {
    return [list $port]
  }
  set step [expr {$first >= $last ? -1 : 1}]
  set bits {}
  for {set index $first} {$index != $last + $step} {incr index $step} {
    lappend bits "$base\[$index\]"
  }
  return $bits
}

proc shn_port_budgets {args} {
  set input_min 50.0
  set output_min 0.0
  set clock_period [get_property [get_clocks clk_i] period]

  # Ports of this unit, grouped by time
  set budgets [open $::env(SHN_BUDGETS)]
  array set input_ports {}
  array set output_ports {}
  set untimed ""
  set found 0
  while {[gets $budgets line] >= 0} {
    if {[regexp {^# Untimed ports \(-\) take ([\d.]+) ps on each side} $line -> share]} {
      set untimed $share
      continue
    }
    lassign $line module port direction time
    if {$module ne $::env(DESIGN_NAME)} {
      continue
    }
    incr found
    if {$time eq "-"} {
      if {$untimed eq ""} {
        error "$::env(SHN_BUDGETS) has an untimed port ahead of its untimed share"
      }
      set time [expr {$direction eq "input" ? $untimed : $clock_period - $untimed}]
    }
    if {$direction eq "input"} {
      lappend input_ports($time) {*}[shn_port_bits $port]
    } else {
      lappend output_ports([expr {$clock_period - $time}]) {*}[shn_port_bits $port]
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
