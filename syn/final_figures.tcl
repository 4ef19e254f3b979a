# Figures of the finished layout by corner, for pnr_report.py
# The stock report gives one worst slack over both corners and no count of routed nets, so we
# write both here, with the worst failing path to each endpoint at each corner.
set figures [file join $::env(REPORTS_DIR) final_figures.rpt]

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

# Worst slack and failing paths at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $figures a]
    puts $out "corner $corner $check"
    close $out
    report_checks -path_delay $delay -corner $corner -format slack_only >> $figures
    report_checks -path_delay $delay -corner $corner -slack_max 0 -group_path_count 1000 \
      -endpoint_path_count 1 -format json > [file join $::env(REPORTS_DIR) failing_${corner}_${check}.json]
  }
}
