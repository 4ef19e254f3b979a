# Port budgets from the clock at the unit's registers
#
# We lay out each unit as a block of a hierarchical flow whose top-level tree balances every
# unit's insertion delay, so a port sees the clock when the unit's registers do. After our own
# tree the port delays are set again relative to the clock pin of one register, the one whose
# clock arrives at the median time over the flip-flops and macros at the WC corner. The median
# keeps a few registers near the clock port or at the end of a long branch from pulling the
# reference away from the bulk. A reference pin, unlike one source latency on a virtual clock,
# follows the tree at each corner, so that the BC corner's hold is not timed against the WC
# corner's latency. A unit without edge-triggered registers (the clock gate, a path straight
# through) keeps its delays from the ideal clock.
source $::env(SHN_PORT_BUDGETS)

# Latest clock arrival at each register, which is that of the WC corner
set arrivals {}
set unclocked 0
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival eq "" || abs($arrival) > 1e6} {
    incr unclocked
    continue
  }
  lappend arrivals [list $arrival $pin]
}
if {$unclocked > 0} {
  error "$unclocked register clock pins of $::env(DESIGN_NAME) have no clock arrival"
}

# Median register as the reference
set count [llength $arrivals]
if {$count == 0} {
  puts "Port clock latency 0.0 ps (no register clock pins, ideal clock)"
} else {
  set median [lindex [lsort -real -index 0 $arrivals] [expr {($count - 1) / 2}]]
  lassign $median latency reference
  shn_port_budgets -reference_pin $reference
  puts [format "Port clock latency %.1f ps (median of %d register clock pins, WC, at %s)" \
    $latency $count [get_full_name $reference]]
}
