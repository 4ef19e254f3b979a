# gatesyn script for unit_budgets.py: the worst slack through each border pin, then its
# latest arrival, with the pin as the end of a path of zero maximum delay
# Usage: gatesyn unit_budgets.tcl NETLIST PIN_LIST (with the flow's variables in the environment)
lassign $argv netlist pin_list

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

set handle [open $pin_list]
set names [split [string trim [read $handle]] "\n"]
close $handle

report_wns
report_tns
puts "BEGIN slacks"
foreach name $names {
  puts "slack $name [get_property [get_pins $name] slack_max]"
}
puts "END slacks"

# In groups, as the whole list at once ran out of memory
set group 5000
puts "BEGIN arrivals"
for {set first 0} {$first < [llength $names]} {incr first $group} {
  set pins {}
  foreach name [lrange $names $first [expr {$first + $group - 1}]] {
    lappend pins [get_pins $name]
  }
  set_max_delay 0 -to $pins
  report_checks -format end -to $pins -group_count $group
  unset_path_exceptions -to $pins
}
puts "END arrivals"
