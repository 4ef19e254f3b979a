# Figures of a finished layout for the results table, read by pnr_report.py
set figures $::env(REPORTS_DIR)/unit_figures.rpt

# Signal nets with two pins or more, and those with wires
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set out [open $figures w]
puts $out "nets $nets routed $routed"
close $out

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $figures a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -corner $corner -format slack_only >> $figures
  }
}
