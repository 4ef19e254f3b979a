# gatesyn script: time a synthesized netlist at the slow corner and list every endpoint with
# negative setup slack, one line each, between markers for timing_units.py, after the worst
# setup slack of the whole netlist
# Usage: gatesyn timing_units.tcl NETLIST (with the flow's variables in the environment)
set netlist [lindex $argv 0]

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

report_wns
report_tns
report_worst_slack -max
puts "BEGIN failing endpoints"
report_checks -format end -slack_max 0 -group_count 10000000
puts "END failing endpoints"
