# Port budgets from the clock at the unit's registers
#
# The port delays refer to the virtual clock clk_ports, which we now give the unit's own clock
# latency. We take the median over the clock pins of the flip-flops and macros, because a few
# registers near the clock port or at the end of a long branch would pull a mean away from the
# bulk. The latest arrival of a pin is that of the WC corner. The value is set as source latency,
# because a virtual clock's network latency is dropped once the clocks are propagated. A unit
# without edge-triggered registers (the clock gate, a path straight through) keeps zero.
set port_clock [get_clocks -quiet clk_ports]
if {[llength $port_clock] != 1} {
  error "no virtual clock clk_ports in the constraints of $::env(DESIGN_NAME)"
}

# Clock arrival at each register
set arrivals {}
set unclocked 0
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq "" || abs($arrival) > 1e6} {
    incr unclocked
    continue
  }
  lappend arrivals $arrival
}
if {$unclocked > 0} {
  error "$unclocked register clock pins of $::env(DESIGN_NAME) have no clock arrival"
}

# Median
set count [llength $arrivals]
if {$count == 0} {
  set latency 0.0
} else {
  set arrivals [lsort -real $arrivals]
  set middle [expr {$count / 2}]
  if {$count % 2} {
    set latency [lindex $arrivals $middle]
  } else {
    set latency [expr {([lindex $arrivals [expr {$middle - 1}]] + [lindex $arrivals $middle]) / 2.0}]
  }
}

set_clock_latency -source $latency $port_clock
puts [format "Port clock latency %.1f ps (median of %d register clock pins, WC)" $latency $count]
